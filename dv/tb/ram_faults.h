#pragma once

#include <string>
#include <vector>

namespace bss {

// Read data of a RAM macro instance, as the macro model applies it
enum class StuckMode { none = 0, zero = 1, one = 2 };

// Tag-table macros of the design: a macro holds one eighth of a bank, picked
// by the top three bits of the tag index.
constexpr int kTagBanks = 2;
constexpr int kTagMacrosPerBank = 8;
constexpr int kTagIndicesPerMacro = 128;

// The mode takes effect at the next rising clock edge and holds until it is
// set again. Only the read data changes, the stored words stay as written.
// Throws when bank or macro is out of range, or when the model has not
// registered that macro yet (before the first evaluation of the design).
void set_tag_macro_stuck(int bank, int macro, StuckMode mode);

// Every tag-table macro back to StuckMode::none
void release_tag_macros();

// Tag indices held by one macro of a bank, in ascending order
std::vector<int> tag_macro_indices(int bank, int macro);

// Macro of a bank that holds a tag index
int tag_macro_of_index(int index);

// Instance paths registered by the macro models, for messages
const std::vector<std::string>& ram_macro_paths();

}  // namespace bss

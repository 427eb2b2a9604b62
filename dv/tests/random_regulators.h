#pragma once

#include "tests.h"

namespace bss {

// RANDOM REGULATOR SETTINGS

inline int random_period(Random& rng) {
  switch (rng.range(0, 4)) {
    case 0: return int(rng.range(0, 1));
    case 1: return int(rng.range(2, 8));
    case 2: return int(rng.range(9, 200));
    case 3: return int(rng.range(1000, 4000));
    default: return int(rng.range(0xF000, 0xFFFF));
  }
}

inline int random_tokens(Random& rng) {
  switch (rng.range(0, 5)) {
    case 0: return 0;
    case 1: return 1;
    case 2: return int(rng.range(2, 8));
    case 3: return int(rng.range(9, 40));
    case 4: return int(rng.range(41, 300));
    default: return int(rng.range(0xF00, 0xFFF));
  }
}

// New settings for the given number of partitions and, now and then, a new period
inline void randomize_regulators(Bank& bank, Random& rng, int changes) {
  if (changes >= kPartitions || rng.chance(0.3)) bank.set_refill_period(random_period(rng));
  for (int change = 0; change < changes; change++) {
    int p = changes >= kPartitions ? change : int(rng.range(0, kPartitions - 1));
    if (rng.chance(0.3))
      bank.regulator[p] ^= reg::kRegulatorEnable;
    else
      bank.set_regulator(p, rng.chance(0.7), random_tokens(rng), random_tokens(rng));
  }
}

}  // namespace bss

#pragma once

#include <cstdint>
#include <vector>

#include "bank.h"
#include "types.h"

namespace bss {

// Random write and read streams
struct TrafficProfile {
  int id_count = 256;  // AWID drawn from 0 to id_count - 1
  std::vector<uint64_t> lines;  // line addresses that bursts start from, to make lines meet
  double pool_chance = 0.5;     // otherwise a random address
  int len_min = 0;              // AWLEN range for full-line INCR bursts
  int len_max = 3;
  double narrow = 0;  // chance of a narrow INCR burst
  double fixed = 0;
  double wrap = 0;
  double odd = 0;  // chance of burst type 3 or AWSIZE 7

  // Sideband
  int tag_min = 0;
  int tag_max = 63;
  double tph_absent = 0.05;  // TPH = 0 with PH and ST zero
  double malformed = 0;
  int rid_count = 8;
  int rid_base = 0x100;  // requester IDs rid_base to rid_base + rid_count - 1, disjoint per port

  double read_chance = 0;  // chance of a read with each burst
  bool read_sideband = false;  // reads carry ARUSER drawn as AWUSER is
};

BurstRequest make_burst(const TrafficProfile& profile, Random& rng);
ReadRequest make_read(const TrafficProfile& profile, Random& rng);
std::vector<uint64_t> make_line_pool(Random& rng, int pages, int lines_per_page);

struct BankOptions {
  int steer = -1;  // -1 random
  int donor_mode = -1;
  int tag_min = 0;
  int tag_max = 63;
  double stash = 0.7;     // fraction of tags that stash
  double forced = 0.2;
  double reserved = 0;
  int limit_min = 4;
  int limit_max = 40;
  double narrow_ways = 0.1;  // chance of a partition with few or no ways
};

// Random tables for one bank; rules and windows draw from the line pool
Bank random_bank(Random& rng, const BankOptions& options, const std::vector<uint64_t>& pool);

// Changes a few random words of a bank, as software does between commits
void mutate_bank(Bank& bank, Random& rng, int changes, const BankOptions& options, const std::vector<uint64_t>& pool);

// Tables that stash the given fraction of TPH tags with ample credit
Bank stream_bank(Random& rng, double stash_fraction, int tag_count);

}  // namespace bss

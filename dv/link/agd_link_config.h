#pragma once

namespace agd {

// Sizes of one adapter configuration, as the interface specification gives them
struct LinkConfig {
  const char* name;
  int num_lanes;
  int num_spares;
  int rx_buf_depth;

  constexpr int phys_lanes() const { return num_lanes + num_spares; }
  constexpr int beat_slots() const { return num_lanes / 4; }  // four lane words to a slot
  constexpr int flit_rows() const { return 64 / num_lanes; }
};

constexpr LinkConfig kDefaultConfig{"default", 32, 2, 256};
constexpr LinkConfig kSmallConfig{"small", 8, 1, 64};

// The C++ is compiled once per bench binary, at the configuration its RTL was verilated with
#ifdef AGD_LINK_SMALL
constexpr LinkConfig kConfig = kSmallConfig;
#else
constexpr LinkConfig kConfig = kDefaultConfig;
#endif

}  // namespace agd

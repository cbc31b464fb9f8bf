#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "agd_link_bench.h"

namespace agd {

constexpr uint32_t kIdValue = 0x41440001;
constexpr uint32_t kRemoteBase = 0x800;

// APB4 DRIVER
enum class ApbStatus { kOkay, kError, kTimeout };

struct ApbResult {
  ApbStatus status = ApbStatus::kTimeout;
  uint32_t data = 0;
  uint64_t start = 0;  // cycle of the setup phase
  uint64_t end = 0;    // cycle in which PREADY was sampled high
  bool ok() const { return status == ApbStatus::kOkay; }
  bool error() const { return status == ApbStatus::kError; }
};

const char* apb_status_name(ApbStatus status);

// One APB requester per end. The blocking calls advance the bench until PREADY or the cycle bound.
class ApbPort {
 public:
  ApbPort(Bench& bench, int end, uint64_t limit = kLocalLimit);
  ApbPort(const ApbPort&) = delete;
  ApbPort& operator=(const ApbPort&) = delete;

  static constexpr uint64_t kLocalLimit = 64;
  static constexpr uint64_t kRemoteLimit = 120000;

  ApbResult read(uint32_t address);
  ApbResult write(uint32_t address, uint32_t data, uint32_t strobe = 0xf);

  // Reports a bench error unless the access ends with PREADY and no PSLVERR
  uint32_t read_ok(uint32_t address);
  void write_ok(uint32_t address, uint32_t data, uint32_t strobe = 0xf);

  // Reports a bench error unless the access ends with PSLVERR
  void read_error(uint32_t address);
  void write_error(uint32_t address, uint32_t data);

  // Split accesses, for both ends in one cycle and for accesses around a reset: start() puts the
  // setup phase on the pins of the next cycle, and poll() reports completion once the bench ran.
  void start(uint32_t address, bool write, uint32_t data = 0, uint32_t strobe = 0xf);
  bool busy() const { return active_; }
  bool poll();  // true once finished, result() then holds the outcome
  void abandon();
  const ApbResult& result() const { return result_; }

  void set_limit(uint64_t limit) { limit_ = limit; }
  uint64_t limit() const { return limit_; }
  int end() const { return end_; }

 private:
  ApbResult wait();
  void track_reset();
  void phase();
  void check(const Bench::Apb& pins);

  Bench& bench_;
  int end_;
  uint64_t limit_;
  bool was_in_reset_ = true;
  uint64_t released_at_ = 0;  // first cycle with rst_n high after the last reset
  bool active_ = false;
  bool setup_done_ = false;
  uint64_t access_cycles_ = 0;
  ApbResult result_;
};

// Runs both ports to completion, stepping the bench once a cycle
bool apb_both(Bench& bench, ApbPort& first, ApbPort& second);

// One APB requester at each end
struct ApbPair {
  explicit ApbPair(Bench& bench) : port{ApbPort(bench, 0), ApbPort(bench, 1)} {}
  ApbPort& operator[](int end) { return port[end]; }
  std::array<ApbPort, kEnds> port;
};

// An adapter that answers PSLVERR to its ID register has no register file, and the test stops there
bool registers_answer(Bench& bench, ApbPair& apb);

// REGISTER MAP
// The register table of the interface specification, typed in. Tests check the register header
// against it and address the registers through the header.
enum class RegAccess { kRO, kRW, kWO, kW1C, kRC };

struct RegSpec {
  const char* name;
  uint32_t address;
  RegAccess access;
  uint32_t reset;
  uint32_t fields;  // bits the specification defines
  bool live;        // RO or RC value that changes once the link runs
};

const std::vector<RegSpec>& spec_registers();
const RegSpec* spec_register(const char* name);
const char* access_name(RegAccess access);

// Field positions the tests rely on
constexpr uint32_t kIrqLinkDown = 1u << 0;
constexpr uint32_t kIrqRetrain = 1u << 1;
constexpr uint32_t kIrqOverrun = 1u << 2;
constexpr uint32_t kIrqDisabledDrop = 1u << 3;
constexpr uint32_t kIrqLostFlits = 1u << 4;
constexpr uint32_t kIrqDrainTimeout = 1u << 5;
constexpr uint32_t kIrqLaneFailed = 1u << 6;
constexpr uint32_t kIrqRemoteTimeout = 1u << 7;
constexpr uint32_t kIrqAll = 0xff;

constexpr uint32_t kCmdRetrain = 1u << 0;
constexpr uint32_t kCmdPoison = 1u << 1;
constexpr uint32_t kCmdClearFailed = 1u << 2;

constexpr uint32_t kStackAxi = 1u << 0;
constexpr uint32_t kStackCoh = 1u << 1;
constexpr uint32_t kStackStream = 1u << 2;
constexpr uint32_t kStacksAll = 0x7;


struct CfgStatus {
  bool pending = false;
  int epoch = 0;
  int switch_seq = 0;
  static CfgStatus decode(uint32_t value);
};

// STACK TRACKER
// Follows the configuration epoch of every sequenced flit at both ends' transmit pins, with the
// stack enables each epoch stands for as the test committed them. Ports of a stack that the own
// transmitter has switched off must not take a message, and no flit of an epoch that disables a
// stack may carry one of its messages. Such a message is dropped at the far end, so the model
// marks what its source still has queued on that VC as possibly lost, and the flit is an error
// because a drained stack never leaves one behind.
class StackTracker {
 public:
  explicit StackTracker(Bench& bench);

  // The enables the next epoch will stand for, called once per commit that the test expects
  void expect_commit(uint32_t enable);
  // Epoch numbering restarts at a link reset with every stack enabled
  void link_reset();
  size_t commits() const { return commits_.size() - 1; }

  int epoch(int end) const { return epoch_[end]; }
  uint64_t switches(int end) const { return count_[end]; }
  uint64_t switch_time(int end) const { return switch_time_[end]; }
  int switch_seq(int end) const { return switch_seq_[end]; }
  bool switch_empty(int end) const { return switch_empty_[end]; }
  uint32_t enable(int end) const { return enable_[end]; }
  uint64_t disabled_messages(int end) const { return disabled_messages_[end]; }
  uint64_t epoch_errors() const { return epoch_errors_; }

  std::vector<std::function<void(int end, int epoch, const FlitSeen&)>> on_switch;

 private:
  void flit(const FlitSeen& seen);
  void ports();

  static constexpr uint64_t kOpenSlack = 48;  // port to pins, x8 flit included

  Bench& bench_;
  std::vector<uint32_t> commits_;     // enables by switch count since the last link reset
  std::array<size_t, kEnds> count_{};  // switches seen since the last link reset
  std::array<int, kEnds> epoch_{};
  std::array<uint32_t, kEnds> enable_{kStacksAll, kStacksAll};
  std::array<uint64_t, kEnds> switch_time_{};
  std::array<int, kEnds> switch_seq_{};
  std::array<bool, kEnds> switch_empty_{};
  std::array<uint64_t, kEnds> disabled_messages_{};
  std::array<uint32_t, kEnds> opened_early_{};
  std::array<std::array<uint64_t, 3>, kEnds> first_open_{};
  std::array<bool, kEnds> reported_{};
  uint64_t epoch_errors_ = 0;
};

int stack_of_vc(int vc);

// Register words for a report line, " nothing" when empty
std::string hex_list(const std::vector<uint32_t>& words);

// DELIVERY GAPS
// Longest run of cycles in which a stack delivered nothing at one end's receive ports
class GapWatch {
 public:
  GapWatch(Bench& bench, int end, uint32_t stack);
  void restart();
  uint64_t longest() const;
  uint64_t longest_start() const { return longest_start_; }
  uint64_t deliveries() const { return deliveries_; }

 private:
  void cycle();
  Bench& bench_;
  int end_;
  uint32_t stack_;
  uint64_t last_ = 0;
  uint64_t longest_ = 0;
  uint64_t longest_start_ = 0;
  uint64_t deliveries_ = 0;
  uint64_t seen_ = 0;
};

}  // namespace agd

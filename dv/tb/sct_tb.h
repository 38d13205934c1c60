#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "sct_kernel.h"
#include "sct_mem.h"
#include "sct_model.h"

namespace sct {

struct Options {
  std::string elf;
  std::string name = "test";
  uint64_t seed = 1;
  int read_latency = 24;
  int write_latency = 24;
  int atomic_latency = 12;
  int jitter = 0;                // extra random latency, 0..jitter cycles
  double ar_ready = 1.0;         // probability of ready per cycle
  double aw_ready = 1.0;
  double w_ready = 1.0;
  double atom_ready = 1.0;
  double done_ready = 1.0;
  bool interleave = false;       // interleave R beats of different IDs
  uint64_t watchdog = 20000;     // cycles without any event
  uint64_t max_cycles = 1000000;
  uint64_t reset_at = 0;         // cycle of a reset in mid-traffic, 0 for none
  int reset_cycles = 4;
  bool trace = false;
  bool check_counters = true;
  int sched_mode = 0;            // CTRL scheduling mode written before the first launch
  int latency_sweep = 0;         // k-th read, write and atomic wait k mod this many cycles more
  bool one_read_per_line = false;  // fail on a second data-cache read of a line with one outstanding
  bool ports_only = false;       // no probe events: the model runs alone, checked at the ports
  bool axi_stats = false;        // print read-channel timing per ARID at the end
};

// Failures collected over the run; the first few are printed as they happen.
class Report {
 public:
  void fail(uint64_t cycle, const std::string& what);
  int failures() const { return failures_; }
  const std::string& first() const { return first_; }

 private:
  int failures_ = 0;
  std::string first_;
};

// Words whose loads may legitimately return another thread's value, with every value they held.
class History {
 public:
  void watch(const std::vector<AddrRange>& ranges, const Memory& memory);
  void record(uint32_t addr, uint32_t bytes, const Memory& memory);
  bool held(uint32_t word, uint32_t value) const;
  bool watched(uint32_t addr) const;
  const std::vector<uint32_t>& values(uint32_t word) const;

 private:
  std::vector<AddrRange> ranges_;
  std::map<uint32_t, std::vector<uint32_t>> values_;
};

struct AxiPins;
struct AtomPins;

// Count, sum and range of a cycle count.
struct CycleStats {
  uint64_t count = 0;
  uint64_t sum = 0;
  uint64_t min = ~0ull;
  uint64_t max = 0;
  void add(uint64_t value);
  double mean() const { return count == 0 ? 0.0 : static_cast<double>(sum) / static_cast<double>(count); }
};

// The L2 and memory behind the AXI master.
class AxiSlave {
 public:
  AxiSlave(Memory& memory, const Options& options, const KernelImage& image, Report& report,
           History& history, std::mt19937_64& rng);
  void reset();
  void drive(AxiPins& pins, uint64_t cycle);
  void sample(const AxiPins& pins, uint64_t cycle, bool in_reset);
  // Arms the pokes that wait for an atomic request to the line of addr.
  void atomic_request(uint32_t addr, uint64_t cycle);

  std::function<void(uint32_t addr, uint32_t value)> on_poke;
  std::function<void(uint32_t addr)> on_write;
  uint64_t read_beats = 0;
  uint64_t write_beats = 0;
  uint64_t first_read_beat = 0;
  uint64_t last_read_beat = 0;
  uint64_t events = 0;
  // R beats in the cycles from first + span / 10 to last - span / 10; returns that window in cycles.
  uint64_t middle_read_beats(uint64_t& beats) const;
  void print_read_stats() const;
  int outstanding() const { return static_cast<int>(reads_.size() + writes_.size() + responses_.size()); }

 private:
  struct Read {
    uint32_t id;
    uint32_t addr;
    std::array<uint8_t, 128> data;
    std::array<uint8_t, 4> resp;
    uint64_t accepted;
    uint64_t ready;
    int beat;
  };
  static constexpr uint32_t kReadIds = 36;
  struct WriteBeat {
    std::array<uint8_t, 32> data;
    uint32_t strb;
    bool last;
  };
  struct Address {
    uint32_t addr;
    uint32_t len;
  };
  struct Response {
    uint32_t resp;
    uint64_t ready;
  };
  struct SlowRead {
    uint32_t lo;
    uint32_t hi;
    uint32_t min;
    uint32_t max;
  };
  struct Poke {
    uint32_t line;
    uint32_t delay;
    uint32_t addr;
    uint32_t value;
    bool on_atomic;  // armed by an atomic request to the line instead of its AR
    bool armed;
    uint64_t due;
  };

  void complete_writes(uint64_t cycle);
  uint64_t latency(int base, uint64_t& serial);

  Memory& memory_;
  const Options& options_;
  Report& report_;
  History& history_;
  std::mt19937_64& rng_;
  std::vector<AddrRange> read_errors_;
  std::vector<AddrRange> write_errors_;
  std::vector<Poke> pokes_;
  std::vector<SlowRead> slow_reads_;  // lines answered after a latency of their own
  std::deque<Read> reads_;
  int current_ = -1;  // read whose beats are on R
  std::deque<Address> addresses_;
  std::deque<WriteBeat> write_data_;
  std::deque<Address> writes_;
  std::deque<Response> responses_;
  uint64_t read_serial_ = 0;
  uint64_t write_serial_ = 0;
  bool ar_ready_ = false;
  bool aw_ready_ = false;
  bool w_ready_ = false;
  bool r_valid_ = false;
  bool b_valid_ = false;
  // held-valid checks
  bool ar_pending_ = false;
  uint32_t ar_last_addr_ = 0;
  uint32_t ar_last_id_ = 0;
  bool aw_pending_ = false;
  uint32_t aw_last_addr_ = 0;
  bool w_pending_ = false;
  uint32_t w_last_strb_ = 0;
  // read-channel timing
  std::vector<uint64_t> beat_cycles_;
  std::array<uint64_t, kReadIds> last_ar_{};
  std::array<uint64_t, kReadIds> last_rlast_{};
  std::array<CycleStats, kReadIds> round_by_id_{};
  std::array<CycleStats, kReadIds> gap_by_id_{};
  CycleStats round_;
  CycleStats gap_;
  CycleStats ar_to_rlast_;
  std::map<uint64_t, uint64_t> gap_histogram_;
};

// Performed atomic, in the order the L2 received it.
struct AtomicEvent {
  uint32_t id;
  uint8_t op;
  uint32_t addr;
  uint32_t data;
  uint32_t response;
  bool error;
};

class AtomSlave {
 public:
  AtomSlave(Memory& memory, const Options& options, const KernelImage& image, Report& report,
            History& history, std::mt19937_64& rng);
  void reset();
  void drive(AtomPins& pins, uint64_t cycle);
  void sample(const AtomPins& pins, uint64_t cycle, bool in_reset);
  void clear_reservations(uint32_t addr, uint32_t bytes);

  std::function<void(const AtomicEvent&)> on_atomic;
  uint64_t requests = 0;
  uint64_t events = 0;
  int outstanding() const { return static_cast<int>(responses_.size()); }

 private:
  struct Response {
    uint32_t data;
    bool error;
    uint64_t ready;
  };
  Memory& memory_;
  const Options& options_;
  Report& report_;
  History& history_;
  std::mt19937_64& rng_;
  std::vector<AddrRange> errors_;
  std::map<uint32_t, uint32_t> reservations_;  // thread id to word
  std::deque<Response> responses_;
  uint64_t serial_ = 0;
  bool req_ready_ = false;
  bool rsp_valid_ = false;
};

// Lockstep comparison of the retire trace against the reference model.
class Checker {
 public:
  Checker(Model& model, Report& report, const Options& options, History& history, int partitions,
          int warps_per_partition);

  void issue(uint64_t cycle, int part, int lwarp, uint32_t pc, uint32_t mask, bool replay, int rd, bool rd_we,
             int trap, uint32_t fcsr, int pipe);
  void writeback(uint64_t cycle, int part, int port, int lwarp, int rd, bool rd_we, uint32_t mask, bool whole,
                 bool last, uint32_t fflags, const uint32_t* data);
  void init(uint64_t cycle, int slot, uint32_t pc, uint32_t mask, uint32_t regs);
  void abort(uint64_t cycle, int slot, bool value);
  void context(int slot, uint32_t cta, uint32_t warp_in_cta, uint32_t launch_mask, uint32_t regs, uint32_t threads);
  void atomic(uint64_t cycle, const AtomicEvent& event);
  // Completion report of a CTA: checks that nothing of it is still in flight.
  void cta_reported(uint64_t cycle, int cta, bool trapped);
  // Write response to a burst whose address was accepted in cycle address_cycle.
  void write_response(uint32_t line, uint64_t address_cycle);
  // Trap report of the scheduler (unit 0), an ALU (1) or the LSU (2) on its way to dispatch.
  void trap(uint64_t cycle, int unit, int part, int slot, uint32_t mask, uint32_t pc, uint32_t cause);
  // Shared memory takes lanes of a warp's shared access, which the model then performs.
  void shared_start(uint64_t cycle, int part, int lwarp, uint32_t pc, uint32_t lanes);
  // Ties the cycle's retirements without a result to their instructions, after its trap reports.
  void settle_retirements(uint64_t cycle);
  void finish(uint64_t cycle);
  // Checks a trap report against the model's traps of the CTA and their retirement; empty if it holds.
  std::string check_trap_report(int cta, uint32_t warp, uint32_t mask, uint32_t pc, uint32_t cause) const;

  uint64_t issued[2] = {0, 0};
  uint64_t pipe_issues[2][5] = {};
  uint64_t model_alu[2] = {0, 0};  // issues that the model places on the integer pipe
  uint64_t events = 0;
  uint64_t instructions = 0;
  uint64_t settled_racy = 0;
  uint64_t shared_issued = 0;     // shared loads and stores with a lane to perform
  uint64_t shared_rounds = 0;     // their bank rounds by the conflict rules
  uint64_t shared_rmw = 0;        // shared atomics and sub-word stores
  uint64_t shared_started = 0;
  std::map<uint32_t, uint64_t> replays;  // by PC
  std::map<uint32_t, uint64_t> replay_run;  // most replays of one issue, by PC
  std::function<void(int slot, uint32_t pc)> on_issue;

 private:
  struct AtomicLane {
    uint64_t serial;
    int lane;
    AtomicRequest request;
  };
  struct AtomicInstr {
    uint32_t expected = 0;
    uint32_t seen = 0;
    std::array<uint32_t, kWarpSize> response{};
    std::array<bool, kWarpSize> error{};
  };
  struct Pending {
    ExecRecord rec;
    uint32_t covered = 0;
    uint64_t serial = 0;
    uint64_t cycle = 0;
    int trap = -1;  // index in its CTA's model traps
    uint32_t shared_done = 0;       // lanes that shared memory has performed
    uint32_t shared_undefined = 0;  // load lanes that read a byte never written
  };
  struct SharedAccess {
    ExecRecord rec;
    uint64_t serial = 0;
    uint32_t left = 0;
  };
  static constexpr uint64_t kNever = ~0ull;
  // In-flight instruction without a register result. A retirement on the trace does not name it.
  struct NoResult {
    int trap = -1;
    uint64_t issued = 0;
    int port = -1;                // writeback port it retires on, -1 if not known
    std::vector<uint32_t> lines;  // lines of its write bursts still without a response
    bool retired = false;
  };
  // Cycles between which the trap's instruction retired, as far as the retire trace tells.
  struct Retirement {
    uint64_t earliest = kNever;
    uint64_t latest = kNever;
    uint64_t reported = kNever;  // cycle of its trap report
  };
  struct SlotState {
    int warp = -1;
    bool init_seen = false;
    uint32_t init_pc = 0;
    uint32_t init_mask = 0;
    uint32_t init_regs = 0;
    bool ctx_seen = false;
    uint32_t ctx_cta = 0;
    uint32_t ctx_warp = 0;
    uint32_t ctx_mask = 0;
    uint32_t ctx_regs = 0;
    uint32_t ctx_threads = 0;
    bool aborted = false;
    bool after_trap = false;  // issued past its own trap
    bool precise = false;     // reached the instruction of a precise trap
    uint32_t precise_pc = 0;
    uint64_t abort_cycle = 0;
    int no_result_inflight = 0;
    std::vector<NoResult> no_result;
    size_t no_result_unknown = 0;  // retirements not tied to one instruction
    std::vector<int> retiring;     // writeback ports of this cycle's retirements without a result
    std::deque<std::pair<uint32_t, uint32_t>> memory_recent;  // pc and mask
    std::map<uint32_t, uint64_t> replay_run;                 // replays since the last issue, by PC
    std::deque<SharedAccess> shared;  // issued shared accesses not yet wholly performed
  };

  int bind(uint64_t cycle, int slot);
  void precise_trap(uint64_t cycle, SlotState& s, int warp, uint32_t mask, uint32_t pc, uint32_t cause,
                    const std::string& where);
  bool past_misaligned_jump(const Warp& w) const;
  void retired_trap(uint64_t cycle, int warp, uint32_t mask, uint32_t pc, uint32_t cause,
                    const std::string& where);
  void settle(uint64_t cycle, Pending& pending, int slot, int lane, uint32_t value);
  void retire_no_result(uint64_t cycle, SlotState& s, int port);
  Retirement& retirement(int cta, int trap);
  int warp_slot(int part, int lwarp) const;
  uint32_t done_lanes(int warp) const;

  Model& model_;
  Report& report_;
  const Options& options_;
  History& history_;
  int partitions_;
  int warps_per_partition_;
  std::vector<SlotState> slots_;
  std::map<uint32_t, Pending> pending_;  // key slot, fp, rd
  std::map<uint32_t, std::deque<AtomicLane>> atomic_expect_;  // per thread id, program order
  std::map<uint64_t, AtomicInstr> atomic_instr_;
  uint64_t serial_ = 0;
  std::vector<bool> warp_bound_;
  std::map<std::pair<int, int>, Retirement> retired_traps_;  // CTA and trap index
  std::map<int, uint64_t> cta_abort_;  // first abort cycle of each CTA
  std::vector<std::pair<int, int>> retired_now_;  // CTA and trap index of this cycle's exact retirements
};

}  // namespace sct

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "Vsct_core.h"
#include "svdpi.h"
#include "verilated.h"

#include "sct_tb.h"
#include "sct_tb_pins.h"

using namespace sct;

namespace {

#ifdef SCT_BUILD_LARGE
constexpr int kPartitions = 2;
constexpr int kWarpsPerPartition = 16;
constexpr uint32_t kBuildId = 1;
#else
constexpr int kPartitions = 1;
constexpr int kWarpsPerPartition = 8;
constexpr uint32_t kBuildId = 0;
#endif

// APB REGISTER OFFSETS
constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegCtrl = 0x004;
constexpr uint32_t kRegStatus = 0x008;
constexpr uint32_t kRegTrapCta = 0x010;
constexpr uint32_t kRegTrapInfo = 0x014;
constexpr uint32_t kRegTrapMask = 0x018;
constexpr uint32_t kRegTrapPc = 0x01C;
constexpr uint32_t kRegCycles = 0x100;
constexpr uint32_t kRegIssued0 = 0x104;
constexpr uint32_t kRegFmaBusy0 = 0x10C;
constexpr uint32_t kRegAluBusy0 = 0x114;
constexpr uint32_t kRegAxiRdBeats = 0x150;
constexpr uint32_t kRegAxiWrBeats = 0x154;
constexpr uint32_t kRegAtomics = 0x158;
constexpr uint32_t kRegSmemRounds = 0x160;
constexpr uint32_t kRegSmemBusy = 0x164;
constexpr uint32_t kRegMmaBusy0 = 0x180;
constexpr uint32_t kCtrlReset = 0x00400001;
constexpr uint32_t kCtrlClear = 0x8;

constexpr int kPipeAlu = 0;
constexpr int kPipeFma = 1;
constexpr int kPipeMma = 4;

BuildConfig build_config() {
  BuildConfig build;
  build.partitions = kPartitions;
  build.warp_slots = kPartitions * kWarpsPerPartition;
  build.granules_per_partition = kPartitions == 2 ? 64 : 32;
  build.smem_bytes = kPartitions == 2 ? 65536 : 16384;
  return build;
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof(text), "%08x", value);
  return text;
}

struct ProbeEvent {
  enum Kind { CTX, INIT, ABORT, WB, TRAP, ISSUE, SMEM } kind;
  int a[10];
  uint32_t data[32];
};

struct ApbOp {
  bool write;
  uint32_t addr;
  uint32_t data;
  std::function<void(uint32_t, bool)> done;
};

struct CtaTrack {
  int model_cta;
  bool reported = false;
};

class Testbench {
 public:
  Testbench(const Options& options, const KernelImage& image, int argc, char** argv);
  int run();
  std::vector<ProbeEvent> events;

 private:
  void start_run();
  void step();
  void drive();
  void sample();
  void process_events();
  void command_processor_drive();
  void command_processor_sample();
  void apb_drive();
  void apb_sample(bool in_reset);
  void check_reset_outputs();
  void apb(bool write, uint32_t addr, uint32_t data, std::function<void(uint32_t, bool)> done);
  void queue_initial_register_checks();
  void queue_final_register_checks();
  void on_done(uint32_t cta, uint32_t status, uint32_t warp, uint32_t mask, uint32_t pc, uint32_t cause);
  bool resources_fit(const Launch& l);
  void first_launch_taken();
  void perf_issue(int slot, uint32_t pc);
  void perf_alu(const CfgRecord& r, int slot, uint32_t pc);
  void perf_smem(const CfgRecord& r, int slot, uint32_t pc);
  void queue_smem_counter_checks();
  void final_checks();
  void dump_state();
  void run_model_alone();

  Options opt_;
  const KernelImage& image_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vsct_core> top_;
  std::mt19937_64 rng_;
  Report report_;
  History history_;
  Memory l2_;
  Memory model_memory_;
  std::unique_ptr<Model> model_;
  std::unique_ptr<Checker> checker_;
  std::unique_ptr<AxiSlave> axi_;
  std::unique_ptr<AtomSlave> atom_;
  AxiPins axi_pins_;
  AtomPins atom_pins_;
  std::deque<std::pair<uint32_t, uint64_t>> write_addresses_;  // line and cycle of each accepted AW

  uint64_t cycle_ = 0;
  uint64_t last_activity_ = 0;
  bool rst_n_ = false;
  int edges_since_release_ = 0;
  bool mid_reset_done_ = false;
  uint64_t reset_until_ = 0;
  uint64_t reset_asserted_cycle_ = 0;

  // command processor
  size_t phase_ = 0;
  size_t launch_index_ = 0;
  bool phase_started_ = false;
  int phase_actions_pending_ = 0;
  std::vector<CtaTrack> ctas_;
  bool done_ready_ = false;
  bool finished_ = false;
  bool final_queued_ = false;
  int final_pending_ = 0;
  uint64_t launches_accepted_ = 0;
  uint64_t reports_ = 0;

  // APB master
  std::deque<ApbOp> apb_queue_;
  int apb_state_ = 0;  // 0 idle, 1 setup, 2 access
  int apb_wait_ = 0;
  uint32_t ctrl_shadow_ = kCtrlReset;
  bool counters_cleared_ = false;
  uint64_t counter_base_cycle_ = 0;
  bool trap_seen_ = false;
  uint32_t last_trap_[5] = {};

  // performance windows
  std::vector<bool> perf_started_slot_;
  int perf_started_ = 0;
  bool perf_window_open_ = false;
  bool perf_window_done_ = false;
  uint64_t perf_window_cycle_ = 0;
  uint64_t alu_window_start_[2] = {0, 0};  // model ALU issues when the window opened
  uint64_t smem_window_start_ = 0;         // shared loads and stores issued when the window opened

  // first transfers after each reset release
  uint64_t release_cycle_ = 0;
  bool launch_offered_ = false;
  bool launch_taken_ = false;
  bool apb_offered_ = false;
  bool apb_answered_ = false;
  uint64_t launch_offer_cycle_ = 0;
  uint64_t apb_offer_cycle_ = 0;
};

Testbench* g_testbench = nullptr;

}  // namespace

// DPI
extern "C" void sct_dpi_issue(int part, int warp, int pc, int mask, int replay, int rd, int rd_we, int trap, int fcsr,
                              int pipe) {
  ProbeEvent e{ProbeEvent::ISSUE, {part, warp, pc, mask, replay, rd, rd_we, trap, fcsr, pipe}, {}};
  g_testbench->events.push_back(e);
}

extern "C" void sct_dpi_wb(int part, int port, int warp, int rd, int rd_we, int mask, int whole, int last, int fflags,
                           const svBitVecVal* data) {
  ProbeEvent e{ProbeEvent::WB, {part, port, warp, rd, rd_we, mask, whole, last, fflags, 0}, {}};
  std::memcpy(e.data, data, sizeof(e.data));
  g_testbench->events.push_back(e);
}

extern "C" void sct_dpi_trap(int unit, int part, int slot, int mask, int pc, int cause) {
  g_testbench->events.push_back(ProbeEvent{ProbeEvent::TRAP, {unit, part, slot, mask, pc, cause}, {}});
}

extern "C" void sct_dpi_smem(int part, int warp, int pc, int lanes) {
  g_testbench->events.push_back(ProbeEvent{ProbeEvent::SMEM, {part, warp, pc, lanes}, {}});
}

extern "C" void sct_dpi_init(int slot, int pc, int mask, int regs) {
  g_testbench->events.push_back(ProbeEvent{ProbeEvent::INIT, {slot, pc, mask, regs}, {}});
}

extern "C" void sct_dpi_abort(int slot, int value) {
  g_testbench->events.push_back(ProbeEvent{ProbeEvent::ABORT, {slot, value}, {}});
}

extern "C" void sct_dpi_ctx(int slot, int cta, int warp_in_cta, int launch_mask, int regs, int threads,
                            int smem_bytes) {
  g_testbench->events.push_back(
      ProbeEvent{ProbeEvent::CTX, {slot, cta, warp_in_cta, launch_mask, regs, threads, smem_bytes}, {}});
}

namespace {

Testbench::Testbench(const Options& options, const KernelImage& image, int argc, char** argv)
    : opt_(options), image_(image), context_(new VerilatedContext), rng_(options.seed) {
  context_->commandArgs(argc, argv);
  top_ = std::make_unique<Vsct_core>(context_.get(), "TOP");
  axi_ = std::make_unique<AxiSlave>(l2_, opt_, image_, report_, history_, rng_);
  atom_ = std::make_unique<AtomSlave>(l2_, opt_, image_, report_, history_, rng_);
  axi_->on_write = [this](uint32_t addr) { atom_->clear_reservations(addr, 1); };
  axi_->on_poke = [this](uint32_t addr, uint32_t value) {
    model_memory_.write32(addr, value);
    atom_->clear_reservations(addr, 4);
  };
  atom_->on_atomic = [this](const AtomicEvent& event) {
    if (!opt_.ports_only) checker_->atomic(cycle_, event);
    axi_->atomic_request(event.addr, cycle_);
  };
}

// A new run after power-up or a reset: memories, model and command processor start over.
void Testbench::start_run() {
  l2_.copy_from(image_.memory);
  model_memory_.copy_from(image_.memory);
  history_.watch(image_.racy, l2_);
  ModelConfig config;
  config.build = build_config();
  config.read_errors = image_.read_errors;
  config.write_errors = image_.write_errors;
  config.atomic_errors = image_.atomic_errors;
  config.racy = image_.racy;
  config.lockstep = !opt_.ports_only;
  config.run_past_traps = opt_.ports_only;
  config.shared_at_start = !opt_.ports_only;
  model_ = std::make_unique<Model>(model_memory_, config);
  checker_ = std::make_unique<Checker>(*model_, report_, opt_, history_, kPartitions, kWarpsPerPartition);
  checker_->on_issue = [this](int slot, uint32_t pc) { perf_issue(slot, pc); };
  axi_->reset();
  atom_->reset();
  write_addresses_.clear();
  phase_ = 0;
  launch_index_ = 0;
  phase_started_ = false;
  phase_actions_pending_ = 0;
  ctas_.clear();
  finished_ = false;
  final_queued_ = false;
  apb_queue_.clear();
  apb_state_ = 0;
  ctrl_shadow_ = kCtrlReset;
  counters_cleared_ = false;
  counter_base_cycle_ = cycle_;
  trap_seen_ = false;
  perf_started_slot_.assign(static_cast<size_t>(kPartitions * kWarpsPerPartition), false);
  perf_started_ = 0;
  perf_window_open_ = perf_window_done_ = false;
  release_cycle_ = cycle_;
  launch_offered_ = launch_taken_ = apb_offered_ = apb_answered_ = false;
  queue_initial_register_checks();
}

void Testbench::apb(bool write, uint32_t addr, uint32_t data, std::function<void(uint32_t, bool)> done) {
  apb_queue_.push_back(ApbOp{write, addr, data, std::move(done)});
}

// APB CHECKS
void Testbench::queue_initial_register_checks() {
  uint32_t id = 0x5C7A0000u | (1u << 12) | (0u << 8) | (kBuildId << 4) | static_cast<uint32_t>(kPartitions);
  apb(false, kRegId, 0, [this, id](uint32_t value, bool error) {
    if (value != id || error) report_.fail(cycle_, "ID reads " + hex(value) + ", expected " + hex(id));
  });
  apb(false, kRegCtrl, 0, [this](uint32_t value, bool error) {
    if (value != kCtrlReset || error) report_.fail(cycle_, "CTRL reads " + hex(value) + " after reset");
  });
  apb(true, kRegId, 0xFFFFFFFFu, [this](uint32_t, bool error) {
    if (error) report_.fail(cycle_, "write to the read-only ID register answered with an error");
  });
  apb(false, 0xFFC, 0, [this](uint32_t value, bool error) {
    if (!error || value != 0) report_.fail(cycle_, "unmapped address 0xFFC did not answer with an error and zero");
  });
  apb(false, kRegTrapInfo, 0, [this](uint32_t value, bool) {
    if ((value >> 31) != 0) report_.fail(cycle_, "TRAP_INFO valid after reset");
  });
}

void Testbench::queue_final_register_checks() {
  final_queued_ = true;
  apb(false, kRegStatus, 0, [this](uint32_t value, bool) {
    if ((value & 1) == 0 || ((value >> 8) & 0x1F) != 0 || ((value >> 16) & 0x3F) != 0)
      report_.fail(cycle_, "STATUS " + hex(value) + " at the end, expected idle with nothing resident");
  });
  apb(false, kRegTrapInfo, 0, [this](uint32_t value, bool) {
    bool valid = (value >> 31) != 0;
    if (valid != trap_seen_) report_.fail(cycle_, "TRAP_INFO valid bit disagrees with the trap reports");
    if (trap_seen_ && (((value >> 8) & 0xF) != last_trap_[4] || (value & 0x1F) != last_trap_[1]))
      report_.fail(cycle_, "TRAP_INFO " + hex(value) + " does not hold the last trap report");
  });
  if (trap_seen_) {
    apb(false, kRegTrapCta, 0, [this](uint32_t value, bool) {
      if (value != last_trap_[0]) report_.fail(cycle_, "TRAP_CTA " + hex(value) + ", last trap report " + hex(last_trap_[0]));
    });
    apb(false, kRegTrapMask, 0, [this](uint32_t value, bool) {
      if (value != last_trap_[2]) report_.fail(cycle_, "TRAP_MASK " + hex(value) + ", last trap report " + hex(last_trap_[2]));
    });
    apb(false, kRegTrapPc, 0, [this](uint32_t value, bool) {
      if (value != last_trap_[3]) report_.fail(cycle_, "TRAP_PC " + hex(value) + ", last trap report " + hex(last_trap_[3]));
    });
  }
  for (const CfgRecord& r : image_.expect_apb) {
    uint32_t offset = r.arg[0];
    uint32_t low = r.arg[1];
    uint32_t high = r.arg[2];
    apb(false, offset, 0, [this, offset, low, high](uint32_t value, bool error) {
      std::printf("register %s reads %u, the kernel expects %u to %u\n", hex(offset).c_str(), value, low, high);
      if (error || value < low || value > high)
        report_.fail(cycle_, "register " + hex(offset) + " reads " + std::to_string(value) + (error ? " with an error" : "") +
                                 ", the kernel expects " + std::to_string(low) + " to " + std::to_string(high));
    });
  }
  for (const CfgRecord& r : image_.perf)
    if (r.type == CFG_PERF_SMEM && !opt_.ports_only) queue_smem_counter_checks();
  auto counters = std::make_shared<std::vector<uint32_t>>();
  const uint32_t informative[] = {0x124, 0x128, 0x12C, 0x130, 0x134, 0x138, 0x140, 0x144, 0x148, 0x14C, 0x15C,
                                   0x168, 0x16C, 0x170, 0x174, 0x178, 0x17C};
  for (uint32_t reg : informative) apb(false, reg, 0, [counters](uint32_t value, bool) { counters->push_back(value); });
  apb(false, kRegId, 0, [counters](uint32_t, bool) {
    if (counters->size() < 17) return;
    const std::vector<uint32_t>& c = *counters;
    std::printf("counters: replays mshr %u wtrack %u order %u bank %u port %u behind %u, bank conflicts %u, "
                "icache %u/%u, dcache hits %u misses %u\n", c[0], c[1], c[2], c[3], c[4], c[10], c[5], c[6], c[7],
                c[8], c[9]);
    std::printf("counters: mshr full %u, miss queued %u, issue stalled on the scoreboard %u/%u, on fetch %u/%u\n",
                c[11], c[12], c[13], c[14], c[15], c[16]);
  });
  if (!opt_.check_counters || counters_cleared_) return;
  auto exact = [this](uint32_t reg, const char* name, std::function<uint64_t()> expected) {
    apb(false, reg, 0, [this, name, expected](uint32_t value, bool) {
      uint32_t want = static_cast<uint32_t>(expected());
      if (value != want) report_.fail(cycle_, std::string(name) + " reads " + std::to_string(value) + ", harness counted " + std::to_string(want));
    });
  };
  for (int p = 0; p < 2 && !opt_.ports_only; p++) {
    bool present = p < kPartitions;
    exact(kRegIssued0 + 4u * static_cast<uint32_t>(p), p ? "ISSUED1" : "ISSUED0",
          [this, p, present]() { return present ? checker_->issued[p] : 0; });
    exact(kRegFmaBusy0 + 4u * static_cast<uint32_t>(p), p ? "FMA_BUSY1" : "FMA_BUSY0",
          [this, p, present]() { return present ? 2 * checker_->pipe_issues[p][kPipeFma] : 0; });
    exact(kRegAluBusy0 + 4u * static_cast<uint32_t>(p), p ? "ALU_BUSY1" : "ALU_BUSY0",
          [this, p, present]() { return present ? 2 * checker_->pipe_issues[p][kPipeAlu] : 0; });
    exact(kRegMmaBusy0 + 4u * static_cast<uint32_t>(p), p ? "MMA_BUSY1" : "MMA_BUSY0",
          [this, p, present]() { return present ? 2 * checker_->pipe_issues[p][kPipeMma] : 0; });
  }
  bool alu_from_model = false;
  for (const CfgRecord& r : image_.perf) alu_from_model = alu_from_model || r.type == CFG_PERF_ALU;
  for (int p = 0; alu_from_model && !opt_.ports_only && p < kPartitions; p++) {
    apb(false, kRegAluBusy0 + 4u * static_cast<uint32_t>(p), 0, [this, p](uint32_t value, bool) {
      uint64_t want = 2 * checker_->model_alu[p];
      std::printf("ALU_BUSY%d reads %u, model expects %llu\n", p, value, static_cast<unsigned long long>(want));
      if (value != static_cast<uint32_t>(want))
        report_.fail(cycle_, "ALU_BUSY" + std::to_string(p) + " reads " + std::to_string(value) +
                                 ", the model counts " + std::to_string(want) + " ALU beats");
    });
  }
  exact(kRegAxiRdBeats, "AXI_RD_BEATS", [this]() { return axi_->read_beats; });
  exact(kRegAxiWrBeats, "AXI_WR_BEATS", [this]() { return axi_->write_beats; });
  exact(kRegAtomics, "ATOMICS", [this]() { return atom_->requests; });
  apb(false, kRegCycles, 0, [this](uint32_t value, bool) {
    uint64_t want = cycle_ - counter_base_cycle_;
    if (value + 8 < want || value > want + 8)
      report_.fail(cycle_, "CYCLES reads " + std::to_string(value) + ", harness counted about " + std::to_string(want));
  });
}

// CLOCK CYCLE
void Testbench::drive() {
  top_->rst_ni = rst_n_;
  command_processor_drive();
  apb_drive();
  axi_->drive(axi_pins_, cycle_);
  atom_->drive(atom_pins_, cycle_);

  top_->m_axi_awready_i = axi_pins_.aw_ready;
  top_->m_axi_wready_i = axi_pins_.w_ready;
  top_->m_axi_bvalid_i = axi_pins_.b_valid;
  top_->m_axi_bid_i = axi_pins_.b_id;
  top_->m_axi_bresp_i = axi_pins_.b_resp;
  top_->m_axi_arready_i = axi_pins_.ar_ready;
  top_->m_axi_rvalid_i = axi_pins_.r_valid;
  top_->m_axi_rid_i = axi_pins_.r_id;
  for (int i = 0; i < 8; i++) {
    uint32_t word;
    std::memcpy(&word, axi_pins_.r_data + 4 * i, 4);
    top_->m_axi_rdata_i[i] = word;
  }
  top_->m_axi_rresp_i = axi_pins_.r_resp;
  top_->m_axi_rlast_i = axi_pins_.r_last;
  top_->atom_req_ready_i = atom_pins_.req_ready;
  top_->atom_rsp_valid_i = atom_pins_.rsp_valid;
  top_->atom_rsp_data_i = atom_pins_.rsp_data;
  top_->atom_rsp_err_i = atom_pins_.rsp_err;
}

void Testbench::sample() {
  axi_pins_.aw_valid = top_->m_axi_awvalid_o;
  axi_pins_.aw_id = top_->m_axi_awid_o;
  axi_pins_.aw_addr = top_->m_axi_awaddr_o;
  axi_pins_.aw_len = top_->m_axi_awlen_o;
  axi_pins_.aw_size = top_->m_axi_awsize_o;
  axi_pins_.aw_burst = top_->m_axi_awburst_o;
  axi_pins_.w_valid = top_->m_axi_wvalid_o;
  for (int i = 0; i < 8; i++) {
    uint32_t word = top_->m_axi_wdata_o[i];
    std::memcpy(axi_pins_.w_data + 4 * i, &word, 4);
  }
  axi_pins_.w_strb = top_->m_axi_wstrb_o;
  axi_pins_.w_last = top_->m_axi_wlast_o;
  axi_pins_.b_ready = top_->m_axi_bready_o;
  axi_pins_.ar_valid = top_->m_axi_arvalid_o;
  axi_pins_.ar_id = top_->m_axi_arid_o;
  axi_pins_.ar_addr = top_->m_axi_araddr_o;
  axi_pins_.ar_len = top_->m_axi_arlen_o;
  axi_pins_.ar_size = top_->m_axi_arsize_o;
  axi_pins_.ar_burst = top_->m_axi_arburst_o;
  axi_pins_.r_ready = top_->m_axi_rready_o;
  atom_pins_.req_valid = top_->atom_req_valid_o;
  atom_pins_.req_op = top_->atom_req_op_o;
  atom_pins_.req_addr = top_->atom_req_addr_o;
  atom_pins_.req_data = top_->atom_req_data_o;
  atom_pins_.req_id = top_->atom_req_id_o;
  atom_pins_.rsp_ready = top_->atom_rsp_ready_o;

  bool in_reset = !rst_n_ || edges_since_release_ < 2;
  // Outputs held by flops fall at the first edge after the reset is asserted, so an APB access
  // may still complete in the cycle rst_ni falls. The internal reset ends at the second edge
  // with rst_ni high, so a port may accept in the cycle after it.
  bool outputs_reset = in_reset && (rst_n_ || cycle_ > reset_asserted_cycle_);
  if (outputs_reset) check_reset_outputs();

  // The memory model answers write bursts in the order of their addresses.
  if (!in_reset && axi_pins_.aw_valid && axi_pins_.aw_ready)
    write_addresses_.push_back({axi_pins_.aw_addr & ~127u, cycle_});
  if (!in_reset && axi_pins_.b_valid && axi_pins_.b_ready && !write_addresses_.empty()) {
    if (!opt_.ports_only) checker_->write_response(write_addresses_.front().first, write_addresses_.front().second);
    write_addresses_.pop_front();
  }
  uint64_t before = axi_->events + atom_->events;
  axi_->sample(axi_pins_, cycle_, in_reset);
  atom_->sample(atom_pins_, cycle_, in_reset);
  if (axi_->events + atom_->events != before) last_activity_ = cycle_;
  if (!in_reset) command_processor_sample();
  apb_sample(outputs_reset);
}

void Testbench::check_reset_outputs() {
  if (cycle_ < 2) return;
  struct Output {
    const char* name;
    bool value;
  } outputs[] = {
      {"launch_ready_o", top_->launch_ready_o != 0},   {"done_valid_o", top_->done_valid_o != 0},
      {"m_axi_awvalid_o", top_->m_axi_awvalid_o != 0}, {"m_axi_wvalid_o", top_->m_axi_wvalid_o != 0},
      {"m_axi_arvalid_o", top_->m_axi_arvalid_o != 0}, {"m_axi_bready_o", top_->m_axi_bready_o != 0},
      {"m_axi_rready_o", top_->m_axi_rready_o != 0},   {"atom_req_valid_o", top_->atom_req_valid_o != 0},
      {"atom_rsp_ready_o", top_->atom_rsp_ready_o != 0}, {"apb_pready_o", top_->apb_pready_o != 0},
  };
  for (const Output& output : outputs)
    if (output.value) report_.fail(cycle_, std::string(output.name) + " is high while the core is in reset");
}

void Testbench::step() {
  // Reset in mid-traffic: everything outstanding is dropped and the test starts over.
  if (opt_.reset_at != 0 && !mid_reset_done_ && cycle_ == opt_.reset_at) {
    mid_reset_done_ = true;
    rst_n_ = false;
    reset_asserted_cycle_ = cycle_;
    context_->assertOn(false);
    reset_until_ = cycle_ + static_cast<uint64_t>(opt_.reset_cycles);
    std::printf("reset asserted at cycle %llu in mid-traffic with %d AXI and %d atomic transactions outstanding\n",
                static_cast<unsigned long long>(cycle_), axi_->outstanding(), atom_->outstanding());
  }
  if (!rst_n_ && cycle_ >= reset_until_) {
    rst_n_ = true;
    context_->assertOn(true);
    edges_since_release_ = 0;
    start_run();
  }

  top_->clk_i = 0;
  drive();
  top_->eval();
  sample();
  top_->clk_i = 1;
  top_->eval();
  if (rst_n_) {
    edges_since_release_++;
  } else {
    axi_->reset();
    atom_->reset();
    events.clear();
  }
  process_events();
  cycle_++;
}

void Testbench::process_events() {
  if (events.empty()) return;
  if (opt_.ports_only) {
    events.clear();
    return;
  }
  last_activity_ = cycle_;
  if (!rst_n_) {
    events.clear();
    return;
  }
  for (int pass = 0; pass <= ProbeEvent::SMEM; pass++) {
    // Retirements without a result are placed once the trap reports of the cycle are known.
    if (pass == ProbeEvent::ISSUE) checker_->settle_retirements(cycle_);
    for (const ProbeEvent& e : events) {
      if (static_cast<int>(e.kind) != pass) continue;
      const int* a = e.a;
      switch (e.kind) {
        case ProbeEvent::CTX:
          checker_->context(a[0], static_cast<uint32_t>(a[1]), static_cast<uint32_t>(a[2]), static_cast<uint32_t>(a[3]),
                            static_cast<uint32_t>(a[4]), static_cast<uint32_t>(a[5]));
          break;
        case ProbeEvent::INIT:
          checker_->init(cycle_, a[0], static_cast<uint32_t>(a[1]), static_cast<uint32_t>(a[2]), static_cast<uint32_t>(a[3]));
          break;
        case ProbeEvent::ABORT:
          checker_->abort(cycle_, a[0], a[1] != 0);
          break;
        case ProbeEvent::WB:
          checker_->writeback(cycle_, a[0], a[1], a[2], a[3], a[4] != 0, static_cast<uint32_t>(a[5]), a[6] != 0,
                              a[7] != 0, static_cast<uint32_t>(a[8]), e.data);
          break;
        case ProbeEvent::TRAP:
          checker_->trap(cycle_, a[0], a[1], a[2], static_cast<uint32_t>(a[3]),
                         static_cast<uint32_t>(a[4]), static_cast<uint32_t>(a[5]));
          break;
        case ProbeEvent::ISSUE:
          checker_->issue(cycle_, a[0], a[1], static_cast<uint32_t>(a[2]), static_cast<uint32_t>(a[3]), a[4] != 0, a[5],
                          a[6] != 0, a[7], static_cast<uint32_t>(a[8]), a[9]);
          break;
        case ProbeEvent::SMEM:
          checker_->shared_start(cycle_, a[0], a[1], static_cast<uint32_t>(a[2]), static_cast<uint32_t>(a[3]));
          break;
      }
    }
  }
  events.clear();
}

// COMMAND PROCESSOR
// The first phase of a kernel without APB writes offers its launch in the first cycle with rst_ni
// high and holds it, and the register checks start an APB access in that cycle too. Both must
// wait while the internal reset is asserted, which check_reset_outputs covers.
void Testbench::first_launch_taken() {
  launch_taken_ = true;
  std::printf("reset released at cycle %llu: first launch offered at +%llu, taken at +%llu\n",
              static_cast<unsigned long long>(release_cycle_),
              static_cast<unsigned long long>(launch_offer_cycle_ - release_cycle_),
              static_cast<unsigned long long>(cycle_ - release_cycle_));
}

bool Testbench::resources_fit(const Launch& l) {
  BuildConfig build = build_config();
  int warps = 0;
  int granules = 0;
  uint32_t smem = 0;
  int cta_slots = 0;
  for (const CtaTrack& track : ctas_) {
    const Cta& cta = model_->ctas[static_cast<size_t>(track.model_cta)];
    if (cta.rejected || track.reported || cta.finished || cta.trapped) continue;
    int count = static_cast<int>(cta.warps.size());
    warps += count;
    granules += count * static_cast<int>(cta.launch.regs / 8);
    smem += (cta.launch.smem + 1023) / 1024 * 1024;
    cta_slots++;
  }
  int need_warps = static_cast<int>((l.threads + 31) / 32);
  return warps + need_warps <= build.warp_slots && cta_slots + 1 <= build.cta_slots &&
         smem + (l.smem + 1023) / 1024 * 1024 <= build.smem_bytes &&
         granules + need_warps * static_cast<int>(l.regs / 8) <= build.partitions * build.granules_per_partition;
}

void Testbench::command_processor_drive() {
  std::uniform_real_distribution<double> coin(0.0, 1.0);
  done_ready_ = coin(rng_) < opt_.done_ready;
  top_->done_ready_i = done_ready_;
  top_->launch_valid_i = 0;
  if (finished_ || phase_ >= image_.phases.size()) return;
  const Phase& phase = image_.phases[phase_];

  // A phase starts when the previous one has reported every CTA and the APB is quiet.
  if (!phase_started_) {
    bool quiet = apb_queue_.empty() && apb_state_ == 0;
    bool all_reported = true;
    for (const CtaTrack& track : ctas_) all_reported = all_reported && track.reported;
    if (phase_ > 0 && !(all_reported && quiet)) return;
    phase_started_ = true;
    if (phase_ == 0 && opt_.sched_mode != 0) {
      phase_actions_pending_++;
      uint32_t value = kCtrlReset | 0x2u;
      apb(true, kRegCtrl, value, [this, value](uint32_t, bool) {
        phase_actions_pending_--;
        ctrl_shadow_ = value;
      });
    }
    for (const CfgRecord& action : phase.actions) {
      if (action.type == CFG_COPY) {
        for (uint32_t k = 0; k < action.arg[2]; k++) {
          uint8_t value = l2_.read8(action.arg[0] + k);
          l2_.write8(action.arg[1] + k, value);
          model_memory_.write8(action.arg[1] + k, value);
        }
      } else if (action.type == CFG_APB_WRITE) {
        phase_actions_pending_++;
        uint32_t addr = action.arg[0];
        uint32_t data = action.arg[1];
        apb(true, addr, data, [this, addr, data](uint32_t, bool error) {
          phase_actions_pending_--;
          if (error) report_.fail(cycle_, "APB write to " + hex(addr) + " answered with an error");
          if (addr == kRegCtrl) {
            ctrl_shadow_ = data & ~(kCtrlClear | 0x4u);
            model_->config.yield_limit = data >> 16;
            if (data & kCtrlClear) {
              counters_cleared_ = true;
              counter_base_cycle_ = cycle_;
            }
          }
        });
      }
    }
  }
  if (phase_actions_pending_ > 0) return;
  if (launch_index_ < phase.launches.size()) {
    const Launch& l = phase.launches[launch_index_];
    if (!launch_offered_) {
      launch_offered_ = true;
      launch_offer_cycle_ = cycle_;
    }
    top_->launch_valid_i = 1;
    top_->launch_pc_i = l.pc;
    top_->launch_cta_i = l.cta;
    top_->launch_threads_i = l.threads;
    top_->launch_regs_i = l.regs;
    top_->launch_smem_i = l.smem;
    top_->launch_param_i = l.param;
  }
}

void Testbench::command_processor_sample() {
  if (top_->launch_valid_i && top_->launch_ready_o) {
    last_activity_ = cycle_;
    if (!launch_taken_) first_launch_taken();
    const Launch& l = image_.phases[phase_].launches[launch_index_];
    if (opt_.trace)
      std::printf("%8llu launch CTA %u taken\n", static_cast<unsigned long long>(cycle_), l.cta);
    bool rejected = Model::launch_check(l, build_config()) != CAUSE_NONE;
    if (!rejected && !opt_.ports_only && !resources_fit(l))
      report_.fail(cycle_, "launch of CTA " + std::to_string(l.cta) + " taken while the resources it needs are in use");
    if (!rejected && (ctrl_shadow_ & 1) == 0)
      report_.fail(cycle_, "launch taken while CTRL.enable is clear");
    int index = model_->launch(l);
    ctas_.push_back(CtaTrack{index});
    if (opt_.ports_only) run_model_alone();
    launches_accepted_++;
    launch_index_++;
    if (launch_index_ == image_.phases[phase_].launches.size()) {
      phase_++;
      launch_index_ = 0;
      phase_started_ = false;
    }
  }
  if (top_->done_valid_o && done_ready_) {
    last_activity_ = cycle_;
    on_done(top_->done_cta_o, top_->done_status_o, top_->done_warp_o, top_->done_mask_o, top_->done_pc_o,
            top_->done_cause_o);
  }
  bool all_launched = phase_ >= image_.phases.size();
  bool all_reported = true;
  for (const CtaTrack& track : ctas_) all_reported = all_reported && track.reported;
  if (all_launched && all_reported && !final_queued_ && apb_queue_.empty() && apb_state_ == 0) {
    queue_final_register_checks();
  }
  if (final_queued_ && apb_queue_.empty() && apb_state_ == 0) finished_ = true;
}

void Testbench::on_done(uint32_t cta_value, uint32_t status, uint32_t warp, uint32_t mask, uint32_t pc,
                        uint32_t cause) {
  reports_++;
  std::string text = "report CTA " + std::to_string(cta_value) + " status " + std::to_string(status) + " warp " +
                     std::to_string(warp) + " mask " + hex(mask) + " pc " + hex(pc) + " cause " + std::to_string(cause);
  std::printf("cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), text.c_str());
  CtaTrack* track = nullptr;
  for (CtaTrack& t : ctas_) {
    if (!t.reported && model_->ctas[static_cast<size_t>(t.model_cta)].launch.cta == cta_value) {
      track = &t;
      break;
    }
  }
  if (track == nullptr) {
    report_.fail(cycle_, text + ": no CTA with that index is waiting for a report");
    return;
  }
  track->reported = true;
  Cta& cta = model_->ctas[static_cast<size_t>(track->model_cta)];
  if (status == DONE_TRAP) {
    trap_seen_ = true;
    uint32_t values[5] = {cta_value, warp, mask, pc, cause};
    std::memcpy(last_trap_, values, sizeof(values));
  }
  if (cta.rejected) {
    if (status != DONE_REJECT || cause != cta.reject_cause || warp != 0 || mask != 0 || pc != 0)
      report_.fail(cycle_, text + ": expected a rejection with cause " + std::to_string(cta.reject_cause));
  } else if (cta.trapped && status != DONE_TRAP) {
    report_.fail(cycle_, text + ": the model expects a trap report");
  } else if (cta.trapped && !opt_.ports_only) {
    std::string why = checker_->check_trap_report(track->model_cta, warp, mask, pc, cause);
    if (!why.empty()) report_.fail(cycle_, text + ": " + why);
  } else if (cta.trapped) {
    // Without probes the retirement order is not seen, so only a CTA with one trap is decided.
    const TrapInfo& t = cta.traps.front();
    if (cta.traps.size() > 1)
      report_.fail(cycle_, text + ": ports only, the model computes " + std::to_string(cta.traps.size()) +
                               " traps for this CTA and which one is first depends on retirement order");
    else if (t.cause != cause || t.mask != mask || t.pc != pc || static_cast<uint32_t>(t.warp_in_cta) != warp)
      report_.fail(cycle_, text + ": model expects a trap in warp " + std::to_string(t.warp_in_cta) + " mask " +
                               hex(t.mask) + " pc " + hex(t.pc) + " cause " + std::to_string(t.cause));
  } else if (!cta.finished) {
    report_.fail(cycle_, text + ": the model has threads of this CTA still running");
  } else if (status != DONE_OK || warp != 0 || mask != 0 || pc != 0 || cause != 0) {
    report_.fail(cycle_, text + ": expected a completion with zero fields");
  }
  for (const CfgRecord& r : image_.expect_done) {
    if (r.arg[0] == cta_value && (status != r.arg[1] || cause != r.arg[2]))
      report_.fail(cycle_, text + ": the kernel expects status " + std::to_string(r.arg[1]) + " cause " +
                               std::to_string(r.arg[2]));
  }
  if (!cta.rejected && !opt_.ports_only) checker_->cta_reported(cycle_, track->model_cta, status == DONE_TRAP);
  if (status == DONE_TRAP) model_->abort_cta(track->model_cta);
}

// APB MASTER
void Testbench::apb_drive() {
  if (apb_state_ == 0 && !apb_queue_.empty()) {
    apb_state_ = 1;
    apb_wait_ = 0;
    if (!apb_offered_) {
      apb_offered_ = true;
      apb_offer_cycle_ = cycle_;
    }
  }
  top_->apb_psel_i = apb_state_ != 0;
  top_->apb_penable_i = apb_state_ == 2;
  if (apb_state_ != 0) {
    const ApbOp& op = apb_queue_.front();
    top_->apb_pwrite_i = op.write;
    top_->apb_paddr_i = op.addr;
    top_->apb_pwdata_i = op.data;
  }
}

// An access started in reset waits in its access phase until the core leaves reset.
void Testbench::apb_sample(bool in_reset) {
  if (apb_state_ == 1) {
    apb_state_ = 2;
    return;
  }
  if (apb_state_ != 2) return;
  if (!top_->apb_pready_o) {
    if (in_reset) apb_wait_ = 0;
    else if (++apb_wait_ == 2) report_.fail(cycle_, "APB access took more than one wait state");
    return;
  }
  if (in_reset) report_.fail(cycle_, "APB access completed while the core is in reset");
  if (!apb_answered_) {
    apb_answered_ = true;
    std::printf("reset released at cycle %llu: first APB access offered at +%llu, answered at +%llu\n",
                static_cast<unsigned long long>(release_cycle_),
                static_cast<unsigned long long>(apb_offer_cycle_ - release_cycle_),
                static_cast<unsigned long long>(cycle_ - release_cycle_));
  }
  last_activity_ = cycle_;
  ApbOp op = apb_queue_.front();
  apb_queue_.pop_front();
  apb_state_ = 0;
  if (op.done) op.done(top_->apb_prdata_o, top_->apb_pslverr_o != 0);
}

// PERFORMANCE WINDOWS
void Testbench::perf_issue(int slot, uint32_t pc) {
  for (const CfgRecord& r : image_.perf) {
    if (r.type == CFG_PERF_ALU) {
      perf_alu(r, slot, pc);
      continue;
    }
    if (r.type == CFG_PERF_SMEM) {
      perf_smem(r, slot, pc);
      continue;
    }
    if (r.type != CFG_PERF_FMA && r.type != CFG_PERF_MMA) continue;
    if (pc == r.arg[0] && !perf_started_slot_[static_cast<size_t>(slot)]) {
      perf_started_slot_[static_cast<size_t>(slot)] = true;
      perf_started_++;
      int resident = 0;
      for (const Cta& cta : model_->ctas)
        if (!cta.rejected) resident += static_cast<int>(cta.warps.size());
      if (perf_started_ == resident && !perf_window_open_) {
        perf_window_open_ = true;
        apb(true, kRegCtrl, ctrl_shadow_ | kCtrlClear, [this](uint32_t, bool) {
          counters_cleared_ = true;
          counter_base_cycle_ = cycle_;
          perf_window_cycle_ = cycle_;
        });
      }
    }
    if (pc == r.arg[1] && perf_window_open_ && !perf_window_done_) {
      perf_window_done_ = true;
      uint32_t permille = r.arg[2];
      bool mma = r.type == CFG_PERF_MMA;
      uint32_t busy_reg = mma ? kRegMmaBusy0 : kRegFmaBusy0;
      std::string pipe = mma ? "MMA" : "FMA";
      auto busy = std::make_shared<std::vector<uint32_t>>();
      for (int p = 0; p < kPartitions; p++)
        apb(false, busy_reg + 4u * static_cast<uint32_t>(p), 0, [busy](uint32_t value, bool) { busy->push_back(value); });
      apb(false, kRegCycles, 0, [this, busy, permille, pipe](uint32_t cycles, bool) {
        for (size_t p = 0; p < busy->size(); p++) {
          double ratio = cycles == 0 ? 0.0 : static_cast<double>((*busy)[p]) / cycles;
          std::printf("perf: %s pipe of partition %zu busy %u of %u cycles = %.1f%% (target %.1f%%)\n", pipe.c_str(), p,
                      (*busy)[p], cycles, 100.0 * ratio, permille / 10.0);
          if (ratio * 1000.0 < permille)
            report_.fail(cycle_, pipe + " busy " + std::to_string(100.0 * ratio) + "% is below the target");
        }
        // Every matrix instruction holds its pipe for two cycles and does 256 multiply-adds.
        if (pipe == "MMA") {
          uint64_t busy_total = 0;
          for (uint32_t b : *busy) busy_total += b;
          double rate = cycles == 0 ? 0.0 : 128.0 * static_cast<double>(busy_total) / cycles;
          std::printf("perf: matrix pipes give %.1f multiply-adds per cycle (%.1f per partition at full rate)\n", rate,
                      128.0);
        }
      });
    }
  }
}

// The window opens when every resident warp has issued the start PC and closes at the first
// issue of the end PC. ALU beats in it are the model's count of integer-pipe issues, two each.
void Testbench::perf_alu(const CfgRecord& r, int slot, uint32_t pc) {
  if (pc == r.arg[0] && !perf_started_slot_[static_cast<size_t>(slot)]) {
    perf_started_slot_[static_cast<size_t>(slot)] = true;
    perf_started_++;
    int resident = 0;
    for (const Cta& cta : model_->ctas)
      if (!cta.rejected) resident += static_cast<int>(cta.warps.size());
    if (perf_started_ == resident && !perf_window_open_) {
      perf_window_open_ = true;
      perf_window_cycle_ = cycle_;
      for (int p = 0; p < kPartitions; p++) alu_window_start_[p] = checker_->model_alu[p];
    }
  }
  if (pc != r.arg[1] || !perf_window_open_ || perf_window_done_) return;
  perf_window_done_ = true;
  uint64_t cycles = cycle_ - perf_window_cycle_;
  for (int p = 0; p < kPartitions; p++) {
    uint64_t beats = 2 * (checker_->model_alu[p] - alu_window_start_[p]);
    double ratio = cycles == 0 ? 0.0 : static_cast<double>(beats) / static_cast<double>(cycles);
    std::printf("perf: ALU of partition %d accepts %llu beats in %llu cycles = %.1f%% (bound %.1f%%)\n", p,
                static_cast<unsigned long long>(beats), static_cast<unsigned long long>(cycles), 100.0 * ratio,
                r.arg[2] / 10.0);
    if (ratio * 1000.0 < r.arg[2])
      report_.fail(cycle_, "ALU of partition " + std::to_string(p) + " busy " + std::to_string(100.0 * ratio) +
                               "% of the window, below the bound");
  }
}

// The window opens when every resident warp has issued the start PC and closes at the first
// issue of the end PC. It counts the shared loads and stores that the model saw issued.
void Testbench::perf_smem(const CfgRecord& r, int slot, uint32_t pc) {
  if (pc == r.arg[0] && !perf_started_slot_[static_cast<size_t>(slot)]) {
    perf_started_slot_[static_cast<size_t>(slot)] = true;
    perf_started_++;
    int resident = 0;
    for (const Cta& cta : model_->ctas)
      if (!cta.rejected) resident += static_cast<int>(cta.warps.size());
    if (perf_started_ == resident && !perf_window_open_) {
      perf_window_open_ = true;
      perf_window_cycle_ = cycle_;
      smem_window_start_ = checker_->shared_issued;
    }
  }
  if (pc != r.arg[1] || !perf_window_open_ || perf_window_done_) return;
  perf_window_done_ = true;
  uint64_t cycles = cycle_ - perf_window_cycle_;
  uint64_t count = checker_->shared_issued - smem_window_start_;
  std::printf("perf: %llu shared loads and stores issued in %llu cycles = %.3f per cycle\n",
              static_cast<unsigned long long>(count), static_cast<unsigned long long>(cycles),
              cycles == 0 ? 0.0 : static_cast<double>(count) / static_cast<double>(cycles));
}

// Rounds are counted from reset, so they must equal the model's rounds of every shared load and
// word store. Atomics and sub-word stores write a cycle after their round and can cost another
// round, so a kernel that counts rounds has none.
void Testbench::queue_smem_counter_checks() {
  auto values = std::make_shared<std::vector<uint32_t>>();
  apb(false, kRegSmemRounds, 0, [this, values](uint32_t value, bool error) {
    if (error) report_.fail(cycle_, "SMEM_ROUNDS at 0x160 answered with an error");
    values->push_back(value);
  });
  apb(false, kRegSmemBusy, 0, [this, values](uint32_t value, bool error) {
    if (error) report_.fail(cycle_, "SMEM_BUSY at 0x164 answered with an error");
    values->push_back(value);
  });
  apb(false, kRegCycles, 0, [this, values](uint32_t cycles, bool) {
    uint32_t rounds = (*values)[0];
    uint32_t busy = (*values)[1];
    uint64_t want = checker_->shared_rounds;
    std::printf("perf: shared memory %u rounds (model %llu for %llu loads and stores), busy %u of %u cycles, "
                "%.3f instructions per busy cycle\n", rounds, static_cast<unsigned long long>(want),
                static_cast<unsigned long long>(checker_->shared_issued), busy, cycles,
                busy == 0 ? 0.0 : static_cast<double>(checker_->shared_issued) / busy);
    if (checker_->shared_rmw != 0)
      report_.fail(cycle_, "the kernel has shared atomics or sub-word stores, whose rounds the model does not predict");
    if (counters_cleared_) report_.fail(cycle_, "counters were cleared, so SMEM_ROUNDS cannot be compared");
    if (rounds != static_cast<uint32_t>(want))
      report_.fail(cycle_, "SMEM_ROUNDS reads " + std::to_string(rounds) + ", the model counts " + std::to_string(want));
    if (busy < rounds || busy > cycles)
      report_.fail(cycle_, "SMEM_BUSY reads " + std::to_string(busy) + ", outside " + std::to_string(rounds) + " to " +
                               std::to_string(cycles) + " cycles");
  });
}

// END OF TEST
void Testbench::final_checks() {
  if (!opt_.ports_only) checker_->finish(cycle_);

  // final memory
  uint64_t words = 0;
  uint64_t relaxed = 0;
  std::vector<uint32_t> pages;
  for (const auto& [page, data] : l2_.pages()) pages.push_back(page);
  for (const auto& [page, data] : model_memory_.pages()) pages.push_back(page);
  std::sort(pages.begin(), pages.end());
  pages.erase(std::unique(pages.begin(), pages.end()), pages.end());
  int reported = 0;
  for (uint32_t page : pages) {
    for (uint32_t off = 0; off < Memory::kPageBytes; off += 4) {
      uint32_t addr = page * Memory::kPageBytes + off;
      uint32_t got = l2_.read32(addr);
      uint32_t want = model_memory_.read32(addr);
      words++;
      if (got == want) continue;
      bool aborted_stores = true;
      for (uint32_t byte = 0; byte < 4; byte++)
        aborted_stores = aborted_stores && model_->byte_allowed(addr + byte, static_cast<uint8_t>(got >> (8 * byte)));
      if ((history_.watched(addr) && history_.held(addr, got)) || aborted_stores) {
        relaxed++;
        continue;
      }
      if (reported++ < 10) report_.fail(cycle_, "final memory at " + hex(addr) + " is " + hex(got) + ", model " + hex(want));
      else report_.fail(cycle_, "final memory mismatch");
    }
  }
  for (const CfgRecord& r : image_.expect_replays) {
    uint64_t seen = opt_.ports_only ? 0 : checker_->replays[r.arg[0]];
    std::printf("replays of pc %s: %llu, the kernel expects at least %u\n", hex(r.arg[0]).c_str(),
                static_cast<unsigned long long>(seen), r.arg[1]);
    if (seen < r.arg[1])
      report_.fail(cycle_, "pc " + hex(r.arg[0]) + " was replayed " + std::to_string(seen) + " times, the kernel expects at least " +
                               std::to_string(r.arg[1]));
    if (r.arg[2] == 0) continue;
    uint64_t run = opt_.ports_only ? 0 : checker_->replay_run[r.arg[0]];
    std::printf("most replays of one issue of pc %s: %llu, the kernel expects at least %u\n", hex(r.arg[0]).c_str(),
                static_cast<unsigned long long>(run), r.arg[2]);
    if (run < r.arg[2])
      report_.fail(cycle_, "no issue of pc " + hex(r.arg[0]) + " was replayed " + std::to_string(r.arg[2]) +
                               " times, the most was " + std::to_string(run));
  }
  for (const CfgRecord& r : image_.expect_yields) {
    uint64_t seen = opt_.ports_only ? 0 : model_->limit_yields;
    std::printf("yields at the limit: %llu, the kernel expects at least %u\n", static_cast<unsigned long long>(seen), r.arg[0]);
    if (seen < r.arg[0])
      report_.fail(cycle_, std::to_string(seen) + " yields at the limit, the kernel expects at least " + std::to_string(r.arg[0]));
  }
  for (const CfgRecord& r : image_.expect_words) {
    uint32_t got = l2_.read32(r.arg[0]);
    if (got != r.arg[1]) report_.fail(cycle_, "word " + hex(r.arg[0]) + " is " + hex(got) + ", the kernel expects " + hex(r.arg[1]));
  }
  for (const CfgRecord& r : image_.perf) {
    if (r.type == CFG_PERF_COPY) {
      // The target holds for the whole run. The middle 80% leaves out the ramp and the drain.
      uint64_t span = axi_->last_read_beat - axi_->first_read_beat + 1;
      double rate = axi_->read_beats == 0 ? 0.0 : 32.0 * static_cast<double>(axi_->read_beats) / static_cast<double>(span);
      uint64_t middle_beats = 0;
      uint64_t middle = axi_->middle_read_beats(middle_beats);
      double middle_rate = middle == 0 ? 0.0 : 32.0 * static_cast<double>(middle_beats) / static_cast<double>(middle);
      std::printf("perf: AXI read data %.2f bytes per cycle over %llu cycles = %.1f%% of 32 (target %.1f%%), "
                  "middle 80%% %.1f%% (%llu beats in %llu cycles)\n", rate, static_cast<unsigned long long>(span),
                  100.0 * rate / 32.0, r.arg[0] / 10.0, 100.0 * middle_rate / 32.0,
                  static_cast<unsigned long long>(middle_beats), static_cast<unsigned long long>(middle));
      if (rate / 32.0 * 1000.0 < r.arg[0]) report_.fail(cycle_, "copy bandwidth below the target");
    } else if ((r.type == CFG_PERF_FMA || r.type == CFG_PERF_MMA || r.type == CFG_PERF_ALU || r.type == CFG_PERF_SMEM) &&
               !perf_window_done_) {
      report_.fail(cycle_, "the measurement window never opened and closed");
    }
  }
  if (opt_.axi_stats) axi_->print_read_stats();
  if (opt_.ports_only) {
    uint64_t retired = 0;
    for (const Warp& w : model_->warps) retired += w.retired;
    std::printf("ports only: the model ran %llu warp instructions alone, none compared at retirement\n",
                static_cast<unsigned long long>(retired));
  }
  std::printf("summary: %llu cycles, %llu launches, %llu reports, %llu warp instructions checked, %llu racy loads, "
              "%llu memory words compared (%llu relaxed)\n",
              static_cast<unsigned long long>(cycle_), static_cast<unsigned long long>(launches_accepted_),
              static_cast<unsigned long long>(reports_), static_cast<unsigned long long>(checker_->instructions),
              static_cast<unsigned long long>(checker_->settled_racy), static_cast<unsigned long long>(words),
              static_cast<unsigned long long>(relaxed));
}

// PORTS-ONLY MODEL
// Without probe events the model cannot follow the core's issue order, so each accepted launch
// runs to its end in the model at once. Atomics, racy loads and SFU approximations then take the
// model's own values, so only kernels whose results do not depend on timing can pass.
void Testbench::run_model_alone() {
  size_t warnings_before = model_->warnings.size();
  std::string error;
  if (!model_->run_standalone(100000000ull, error)) report_.fail(cycle_, "model: " + error);
  for (size_t i = warnings_before; i < model_->warnings.size(); i++) report_.fail(cycle_, "model: " + model_->warnings[i]);
}

void Testbench::dump_state() {
  for (size_t i = 0; i < model_->warps.size(); i++) {
    const Warp& w = model_->warps[i];
    std::printf("  model warp %zu (CTA %u warp %d slot %d): group pc %08x mask %08x, finished %d stopped %d\n", i,
                model_->ctas[static_cast<size_t>(w.cta)].launch.cta, w.warp_in_cta, w.slot, w.conv.group_pc,
                w.conv.group_mask, w.finished, w.stopped);
  }
  std::printf("  AXI outstanding %d, atomics outstanding %d, phase %zu launch %zu\n", axi_->outstanding(),
              atom_->outstanding(), phase_, launch_index_);
}

int Testbench::run() {
  // Checkers are off while the reset input is low, because state is random until the first edges.
  rst_n_ = false;
  context_->assertOn(false);
  reset_until_ = 6;
  model_ = nullptr;
  while (true) {
    if (!rst_n_ && cycle_ < reset_until_) {
      top_->clk_i = 0;
      top_->rst_ni = 0;
      top_->launch_valid_i = 0;
      top_->apb_psel_i = 0;
      top_->apb_penable_i = 0;
      top_->done_ready_i = 0;
      top_->eval();
      if (cycle_ >= 2) check_reset_outputs();
      top_->clk_i = 1;
      top_->eval();
      events.clear();
      cycle_++;
      continue;
    }
    step();
    if (finished_) break;
    if (cycle_ - last_activity_ > opt_.watchdog) {
      report_.fail(cycle_, "watchdog: no activity for " + std::to_string(opt_.watchdog) + " cycles (hang)");
      dump_state();
      break;
    }
    if (cycle_ > opt_.max_cycles) {
      report_.fail(cycle_, "cycle limit reached");
      dump_state();
      break;
    }
    if (report_.failures() > 200) break;
  }
  if (finished_) final_checks();
  top_->final();
  std::printf("%s: %d failures\n", opt_.name.c_str(), report_.failures());
  if (report_.failures() == 0 && finished_) {
    std::printf("TEST PASSED\n");
    return 0;
  }
  if (!report_.first().empty()) std::printf("first failure: %s\n", report_.first().c_str());
  std::printf("TEST FAILED\n");
  return 1;
}

bool parse(int argc, char** argv, Options& opt) {
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    auto value = [&]() -> std::string { return i + 1 < argc ? argv[++i] : ""; };
    if (arg == "--elf") opt.elf = value();
    else if (arg == "--name") opt.name = value();
    else if (arg == "--seed") opt.seed = std::stoull(value());
    else if (arg == "--rd-lat") opt.read_latency = std::stoi(value());
    else if (arg == "--wr-lat") opt.write_latency = std::stoi(value());
    else if (arg == "--atom-lat") opt.atomic_latency = std::stoi(value());
    else if (arg == "--jitter") opt.jitter = std::stoi(value());
    else if (arg == "--ar-ready") opt.ar_ready = std::stod(value());
    else if (arg == "--aw-ready") opt.aw_ready = std::stod(value());
    else if (arg == "--w-ready") opt.w_ready = std::stod(value());
    else if (arg == "--atom-ready") opt.atom_ready = std::stod(value());
    else if (arg == "--done-ready") opt.done_ready = std::stod(value());
    else if (arg == "--backpressure") {
      double p = std::stod(value());
      opt.ar_ready = opt.aw_ready = opt.w_ready = opt.atom_ready = opt.done_ready = p;
    } else if (arg == "--interleave") opt.interleave = true;
    else if (arg == "--watchdog") opt.watchdog = std::stoull(value());
    else if (arg == "--max-cycles") opt.max_cycles = std::stoull(value());
    else if (arg == "--reset-at") opt.reset_at = std::stoull(value());
    else if (arg == "--trace") opt.trace = true;
    else if (arg == "--no-counters") opt.check_counters = false;
    else if (arg == "--sched-mode") opt.sched_mode = std::stoi(value());
    else if (arg == "--lat-sweep") opt.latency_sweep = std::stoi(value());
    else if (arg == "--one-read-per-line") opt.one_read_per_line = true;
    else if (arg == "--ports-only") opt.ports_only = true;
    else if (arg == "--axi-stats") opt.axi_stats = true;
    else if (arg.rfind("+verilator", 0) == 0) continue;
    else {
      std::printf("unknown option %s\n", arg.c_str());
      return false;
    }
  }
  return !opt.elf.empty();
}

}  // namespace

int main(int argc, char** argv) {
  Options opt;
  if (!parse(argc, argv, opt)) {
    std::printf("usage: Vsct_tb --elf KERNEL.elf [options]\nTEST FAILED\n");
    return 1;
  }
  KernelImage image;
  std::string error;
  if (!load_kernel(opt.elf, image, error)) {
    std::printf("ERROR: %s\nTEST FAILED\n", error.c_str());
    return 1;
  }
  Testbench testbench(opt, image, argc, argv);
  g_testbench = &testbench;
  return testbench.run();
}

// -----------------------------------------------------------------------------
// model.h : cycle-exact reference model of the core
// -----------------------------------------------------------------------------

#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "system.h"

namespace mvd {

// =============================================================================
// Sizes
// =============================================================================

constexpr int SREGS = 64;
constexpr int PREDS = 8;
constexpr int VREGS = 32;
constexpr int ACCS = 4;
constexpr int VAS = 8;
constexpr int VLEN_MAX = 64;
constexpr int LANES_MAX = 16;
constexpr uint32_t DMEM_BYTES = 0x10000;
constexpr uint32_t VMEM_BYTES = 0x40000;
constexpr uint32_t VMEM_HALF_LINES = 2048;
constexpr uint32_t IMEM_BYTES = 0x10000;
constexpr uint32_t PC_MASK = 0x7FF;

// MMRF and templates
constexpr int TEMPLATES = 64;
constexpr int TEMPLATE_BYTES = 48;
constexpr uint32_t TEMPLATE_STRIDE = 0x40;
constexpr int64_t AXI_STIM_WINDOW = 64;

// Exit codes
constexpr int EXIT_HALTED = 0;
constexpr int EXIT_PROGRAM_ERROR = 1;
constexpr int EXIT_WATCHDOG = 2;

// =============================================================================
// Architectural state
// =============================================================================

struct Loop {
  uint32_t start = 0;
  uint32_t end = 0;
  uint32_t count = 0;
  bool active = false;
};

// Evaluation of a loop at its END: true when it branches back to START with
// one pass fewer, false when it ends and the next loop outward is evaluated
inline bool loop_end_step(Loop &loop) {
  if (loop.count > 1) {
    loop.count -= 1;
    return true;
  }
  loop.active = false;
  return false;
}

enum VaField { VA_ADDR = 0, VA_STEP, VA_BASE, VA_LEN, VA_MODE, VA_FIELDS };

struct Arch {
  uint32_t sreg[SREGS] = {};
  bool sreg_defined[SREGS] = {};
  bool pred[PREDS] = {};
  Loop loop[2];

  uint8_t vreg[VREGS][VLEN_MAX] = {};
  bool vreg_defined[VREGS][VLEN_MAX] = {};
  uint8_t vpred[PREDS][VLEN_MAX] = {};
  int64_t acc[ACCS][LANES_MAX][2] = {};
  bool acc_defined[ACCS][LANES_MAX][2] = {};
  uint32_t scale[2] = {};
  uint32_t bexp = 0;
  uint32_t sticky[LANES_MAX] = {};
  uint32_t va[VA_FIELDS][VAS] = {};

  uint32_t status = 0;
  uint32_t epc = 0;
  uint32_t estatus = 0;
  uint32_t eseq = 0;
  uint32_t cause = 0;
  uint32_t tval = 0;
  uint32_t ivec = 0;
  uint32_t tvec = 0;

  // MMRF, its order code and the templates
  uint32_t mmrf[LANES_MAX][LANES_MAX] = {};
  bool mmrf_defined[LANES_MAX][LANES_MAX] = {};
  uint32_t mcfg = 0;
  uint8_t tmem[TEMPLATES][TEMPLATE_BYTES] = {};
  bool tmem_defined[TEMPLATES][TEMPLATE_BYTES] = {};

  std::vector<uint8_t> dmem;
  std::vector<uint8_t> dmem_defined;
  std::vector<uint8_t> vmem;
  std::vector<uint8_t> vmem_defined;

  // Coupling
  Loop seq_loop[2];
  std::deque<uint32_t> bcq;
};

// A state change in flight: applied to the speculative copy at vis and to the
// committed copy (and the log) at commit
struct Write {
  int64_t issue = 0;
  int64_t vis = 0;
  int64_t commit = 0;
  int64_t ready = 0;
  std::vector<int> keys;
  bool chain = false;
  bool vis_applied = false;
  int stream = 0;
  // IE of a csrw of STATUS, which interrupt acceptance sees from the cycle
  // after issue, or -1
  int status_ie = -1;
  std::function<void(Arch &)> apply;
  std::string event;
};

struct ModelError {
  int64_t issue;
  std::string text;
};

// A template access of the AXI subordinate from the stimulus file
struct AxiEvent {
  int64_t cycle = 0;
  bool write = false;
  uint32_t address = 0;
  int beats = 0;
  std::vector<uint64_t> words;
};

struct Trap {
  bool active = false;
  bool decode = false;
  int64_t cycle = 0;
  uint32_t cause = 0;
  uint32_t pc = 0;
  uint32_t tval = 0;
  int stream = 0;
};

// =============================================================================
// Coupling, interrupts and triggers
// =============================================================================

constexpr int IBUF_PACKETS = 128;
constexpr int RESIDENT_KERNELS = 4;
constexpr int PREFETCH_QUEUE = 4;
constexpr int BCQ_WORDS = 16;
constexpr int IRQ_LINES = 32;
constexpr int TRIGGERS = 8;

struct Kernel {
  uint32_t start = 0;
  uint32_t count = 0;
  bool operator==(const Kernel &other) const {
    return start == other.start && count == other.count;
  }
};

struct Sequencer {
  bool busy = false;
  bool suspended = false;
  bool refetch = false;
  Kernel kernel;
  uint32_t pc = 0;
  int64_t next_issue = 0;
  int64_t claim = 0;
  bool held_on_pop = false;
};

struct PrefetchJob {
  Kernel kernel;
  uint32_t copied = 0;
  int64_t accept = 0;
  int64_t enter = 0;
  bool trigger = false;
};

// State of the SU's DI stage in one cycle, which decides whether fetch reads
// the IMEM in that cycle
enum FetchState { FETCH_HALTED, FETCH_BUBBLE, FETCH_ISSUE, FETCH_HOLD };

struct StimEvent {
  int64_t cycle = 0;
  bool is_time = false;
  int line = 0;
  bool level = false;
  uint64_t value = 0;
  int64_t step = 1;
};

struct TriggerEntry {
  bool armed = false;
  bool decided = false;
  bool prefetch = false;
  int64_t arm_cycle = 0;
  uint64_t time = 0;
  uint32_t descriptor = 0;
  uint64_t late_time = 0;
};

struct Entry {
  bool active = false;
  int64_t cycle = 0;
  int line = 0;
  uint32_t epc = 0;
  uint32_t estatus = 0;
  uint32_t eseq = 0;
  bool was_loose = false;
  bool suspended_kernel = false;
};

// =============================================================================
// Debug counters
// =============================================================================

// Event counters in the order of their CSR numbers, from CNT_ISSUE_SU (0x304)
enum CounterIndex {
  CNT_ISSUE_SU = 0,
  CNT_ISSUE_SEQ,
  CNT_HOLD_WAIT,
  CNT_HOLD_START,
  CNT_HOLD_PUSH,
  CNT_HOLD_DEBUG,
  CNT_HOLD_POP,
  CNT_HOLD_REFILL,
  CNT_LATE_TRIG,
  CNT_DMA_BEATS,
  COUNTERS
};

constexpr uint32_t CSR_CNT_CTRL = 0x300;
constexpr uint32_t CSR_CNT_CYCLE_LO = 0x302;
constexpr uint32_t CSR_CNT_CYCLE_HI = 0x303;
constexpr uint32_t CSR_CNT_FIRST = 0x304;
constexpr uint32_t CSR_CNT_END = 0x310;
constexpr uint32_t APB_CNT_BASE = 0x900;
constexpr uint32_t APB_CNT_END = 0x940;
constexpr uint32_t APB_TRC_BASE = 0xA00;
constexpr uint32_t APB_TRC_LAST = 0xA1F;
constexpr uint32_t APB_TRC_CTRL = 0xA00;
constexpr uint32_t APB_TRC_SYNC = 0xA04;
constexpr uint32_t APB_TRC_ATID = 0xA08;
constexpr uint32_t APB_TRC_STATUS = 0xA0C;
constexpr uint32_t TRACE_SYNC_RESET = 0x400;
constexpr uint32_t TRACE_ATID_RESET = 0x01;
constexpr uint32_t TRACE_ATID_SETUP = 0x15;
constexpr uint32_t TRACE_CTRL_SETUP = 0xF;

// Values that the counter registers hold
struct CounterValues {
  bool run = true;
  uint64_t cycle = 0;
  uint32_t count[COUNTERS] = {};
};

struct Counters {
  CounterValues held;
  CounterValues at_halt;
  bool halt_taken = false;
  uint32_t previous[COUNTERS] = {};
  uint32_t now[COUNTERS] = {};
  bool halted_before = false;

  // CNT_CTRL writes that take effect at the end of this cycle
  bool core_write = false;
  uint32_t core_value = 0;
  bool apb_write = false;
  uint32_t apb_value = 0;

  // Program DMA channels in start order, and why their beats are not known
  std::vector<int> dma_channels;
  std::string beats_unknown;
  bool running = false;
};

// =============================================================================
// Debug
// =============================================================================

constexpr int DEBUG_BREAKPOINTS = 4;
constexpr int DEBUG_WATCHPOINTS = 2;

// An access of a packet issued in t, compared with the watchpoints of t + 2
// and raised in t + 3
struct WatchHit {
  int64_t issue = 0;
  bool vmem = false;
  bool store = false;
  std::vector<uint32_t> bytes;
  uint32_t bits = 0;
};

// =============================================================================
// Model
// =============================================================================

class Model {
 public:
  explicit Model(int lanes);

  bool read_load(const std::string &path);
  bool read_check(const std::string &path);
  bool read_apb(const std::string &path);
  bool read_stim(const std::string &path);

  int run(int64_t max_cycles);

  bool write_log(const std::string &path);
  bool write_image(const std::string &path);
  bool write_trace_log(const std::string &path);

  std::vector<std::string> messages;

  // The testbench runs its background DMA on channels 4 to 7
  void set_background(bool on) { sys_.background = on; }

  // Background channels timed from the testbench's record of their STARTs
  bool read_background_starts(const std::string &path);

  // DMA timed cycle by cycle against the testbench memory with these settings
  // The testbench writes TRC_ATID, TRC_SYNC and TRC_CTRL ahead of the set-up
  void set_trace_setup(uint32_t period) {
    trace_atid_ = TRACE_ATID_SETUP;
    trace_sync_ = period & 0xFFFF;
    trace_ctrl_ = TRACE_CTRL_SETUP;
    trace_enabled_ = true;
  }

  void set_dma_timing(bool on, const AxiSettings &settings) {
    dma_.timing = on;
    dma_.engine.memory.settings = settings;
    dma_.engine.memory.reseed();
  }

 private:
  // Run control
  void kill_younger();
  void process_writes();
  void take_trap();
  void try_issue();
  bool stream_blocked() const;
  void su_issue(bool &held, int &reason);
  void execute(const uint32_t *slots);

  // Decode
  uint32_t decode_cause(const uint32_t *slots);
  uint32_t slot_cause(int slot, uint32_t word);

  // Slots
  void exec_scalar(int slot, uint32_t word);
  void exec_sls(uint32_t word);
  void exec_ctl(uint32_t word);
  void exec_vector(int slot, uint32_t word, const uint32_t *slots);
  void exec_vl(int slot, uint32_t word);
  void exec_vbfp(uint32_t word);
  void exec_vl_mmrf(uint32_t word);

  // Reads with in-flight and definition checks
  bool pending_on(int key, bool skip_chain);
  void check_read(int key, bool skip_chain = false);
  void check_loop_read(int key);
  uint32_t read_sreg(int index);
  bool read_pred(int index);
  bool slot_predicate(uint32_t word);
  void vpred_mask(int index, bool *mask);
  const uint8_t *read_vreg(int index, const bool *needed);
  uint32_t read_csr(uint32_t number);
  uint32_t lane_word(const uint8_t *bytes, int lane);

  // Writes of the issuing packet
  void emit(Write write);
  void write_sreg(int index, uint32_t value, int latency);
  void write_pred(int index, bool value);
  void write_vreg(int index, const uint8_t *bytes, const bool *mask, int latency);
  void write_vpred(int index, const uint8_t *bits, const bool *mask);
  void write_csr(uint32_t number, uint32_t value);
  void write_va_addr(int index, uint32_t value);
  void queue_packet_writes();

  // MMRF, shuffle and AXI template stimulus
  int mmrf_order() const;
  void mmrf_places(int matrix, int index, bool column, int *rows, int *columns) const;
  const uint8_t *read_mmrf(int matrix, int index, bool column);
  void write_mmrf(int matrix, int index, bool column, const uint8_t *bytes);
  uint32_t mmrf_cause(const uint32_t *slots);
  bool template_guarded(int index, bool write);
  void exec_axi_events();

  void error(const std::string &text);
  void fatal(const std::string &text);

  // A half of fewer lanes holds LANES x 4 x 2048 bytes and aliases above
  // them. The model keeps every byte apart, so an access there is reported.
  template <typename Address>
  void check_vmem_span(Address byte_address, int count) {
    uint32_t held = uint32_t(vbytes_) * VMEM_HALF_LINES;
    for (int k = 0; k < count; ++k) {
      if ((byte_address(k) & 0x1FFFF) < held) continue;
      char text[96];
      std::snprintf(text, sizeof text, "VMEM byte 0x%05x lies above the %u bytes of a half",
                    byte_address(k), held);
      error(text);
      return;
    }
  }
  void log(int64_t cycle, const std::string &body);
  std::string key_name(int key) const;

  int lanes_;
  int vbytes_;
  Arch vis_;
  Arch com_;
  std::vector<uint8_t> imem_;
  std::vector<uint8_t> imem_defined_;
  std::vector<std::pair<uint32_t, uint32_t>> checks_;

  bool trap_halt_ = true;
  uint32_t start_pc_ = 0;

  int64_t cycle_ = 0;
  uint32_t pc_ = 0;
  int64_t next_issue_ = 3;
  bool halt_issued_ = false;
  bool stop_issue_ = false;
  int64_t halted_cycle_ = -1;
  // APB view after the halt: STATUS.TRAPPED, TRAP_CAUSE, TRAP_PC, TRAP_TVAL
  // and the START_PC that the halt loads
  bool apb_trapped_ = false;
  uint32_t apb_trap_cause_ = 0;
  uint32_t apb_trap_pc_ = 0;
  uint32_t apb_trap_tval_ = 0;
  uint32_t apb_start_pc_ = 0;
  Trap trap_;
  std::vector<int64_t> vector_issues_;

  // Issuing packet
  int64_t issue_ = 0;
  uint32_t issue_pc_ = 0;
  bool branch_taken_ = false;
  bool halt_request_ = false;
  uint32_t branch_target_ = 0;
  uint32_t packet_sticky_[LANES_MAX] = {};
  // Commit cycles of the last writes of BEXP, SC0 and SC1, which csrr sees one
  // cycle later than a butterfly does
  int64_t bfp_csr_commit_[3] = {-1, -1, -1};
  uint32_t precise_cause_ = 0;
  uint32_t precise_tval_ = 0;
  std::vector<Write> packet_writes_;

  std::vector<AxiEvent> axi_events_;
  uint8_t mmrf_bytes_[VLEN_MAX] = {};
  // ---------------------------------------------------------------------------
  // Coupling, interrupts and triggers (coupling.cpp, irq.cpp)
  // ---------------------------------------------------------------------------

  // Per-cycle steps
  void prefetch_step();
  void sequencer_refill();
  void sequencer_issue();
  void irq_sample();
  void irq_decide();
  void irq_finish_entry();
  void irq_confirm_entry();
  bool accept_ie() const;
  void trigger_step();

  // Decode and holds
  uint32_t coupling_cause(const uint32_t *slots);
  uint32_t kernel_cause(const uint32_t *slots);
  int packet_pops(const uint32_t *slots);
  size_t bcq_fill() const;
  bool su_hold(const uint32_t *slots, int &reason);
  bool resident(const Kernel &kernel) const;
  bool queued(const Kernel &kernel) const;
  bool kernel_entering() const;
  void fetch_step();
  void trigger_prefetch_step();
  bool overlaps(const Kernel &first, const Kernel &second) const;
  bool overwrites_live_kernel(const Kernel &kernel) const;
  bool request_prefetch(const Kernel &kernel, bool trigger = false);
  Kernel kernel_of(uint32_t word) const;

  // Operations
  uint32_t pop_bcq();
  void push_bcq(uint32_t value, int latency);
  void start_kernel(const Kernel &kernel, int64_t first_issue);
  void save_sequencer();
  void exec_kernel_ctl(uint32_t word);
  void exec_coupling(uint32_t word);
  void exec_rti();
  void resume_from_eseq();
  void rti_end_kernel();
  void exec_trigger(uint32_t word, uint64_t literal = 0);
  void trigger_late(int index);
  void trigger_arm(int index, uint64_t time, uint32_t descriptor, int64_t cycle);
  void tiu_end_cycle();
  void tiu_write(uint32_t number, uint32_t value, int64_t commit);
  void trigger_cancel();
  uint32_t status_value() const;
  uint32_t read_irq_csr(uint32_t number);
  void write_irq_csr(uint32_t number, uint32_t value);
  void check_loop_rules(int lid, bool sequencer, uint32_t pc);
  void check_lp_csr_fetch(uint32_t pc);
  void raise_trap(bool decode, uint32_t cause, uint32_t pc, uint32_t tval);
  uint32_t su_resume_pc(int64_t after) const;

  int stream_ = 0;
  bool loose_ = false;
  std::vector<std::pair<int64_t, bool>> mode_changes_;
  Sequencer seq_;
  // Sequencer ahead of each start_l, loose-mode rti and kernel end of the
  // last four cycles, which a precise trap may cancel
  std::vector<std::pair<int64_t, Sequencer>> sequencer_undo_;
  // Running kernel that this cycle's rti ends, and the ESEQ kernel after it
  bool rti_ending_ = false;
  bool rti_resume_ = false;
  uint32_t rti_eseq_ = 0;
  int64_t seq_start_busy_ = 0;
  bool seq_busy_at_start_ = false;
  bool seq_suspended_at_start_ = false;
  bool seq_held_on_pop_ = false;
  // Empty pop of the kernel packet and decode traps of either stream this
  // cycle, which decide whether the holds are counted
  bool seq_pop_hold_ = false;
  bool su_decode_trap_ = false;
  bool seq_decode_trap_ = false;
  // Kernel of a start_l that holds in DI this cycle while it is not resident
  bool startl_waits_copy_ = false;
  Kernel startl_kernel_;
  std::vector<std::pair<int64_t, uint32_t>> su_issues_;

  // I-Buff, resident table and prefetch engine
  int64_t ibuf_tag_[IBUF_PACKETS];
  std::deque<Kernel> resident_;
  std::deque<PrefetchJob> prefetch_;
  std::vector<PrefetchJob> writing_;
  int64_t prefetch_free_ = 0;
  size_t prefetch_start_count_ = 0;
  FetchState fetch_state_ = FETCH_HALTED;
  FetchState fetch_previous_ = FETCH_HALTED;
  int fetch_block_ = -1;
  bool su_issued_ = false;
  uint32_t start_l_requested_pc_ = 0xFFFFFFFF;
  int64_t start_l_requested_cycle_ = -1;

  // Broadcast queue pushes in flight
  int bcq_pushes_in_flight_ = 0;

  // Interrupt unit
  std::vector<StimEvent> stim_;
  size_t stim_next_ = 0;
  uint32_t irq_level_ = 0;
  uint32_t irq_rising_ = 0;
  uint32_t irq_pending_ = 0;
  uint32_t irq_enable_ = 0;
  Entry entry_;
  bool irq_block_ = false;
  int64_t handler_floor_ = 0;

  // Trigger queue
  TriggerEntry trigger_[TRIGGERS];
  uint64_t time_base_ = 0;
  int64_t time_step_ = 1;
  int64_t time_start_ = 0;
  uint64_t time_history_[4] = {};
  uint32_t trigger_late_ = 0;
  // Late events of this cycle, as entry and armed time, set at its end
  std::vector<std::pair<int, uint64_t>> late_events_;
  int trigger_claim_ = -1;
  int64_t trigger_first_ = 0;
  // Committed STATUS before the commits of this cycle
  uint32_t status_at_start_ = 0;
  // Claimed start already cancelled, whose late event waits for D + 2
  bool trigger_cancelled_ = false;
  // D + 2 of a start that a window cancelled, the last cycle of its claim
  int64_t trigger_window_end_ = -1;
  uint32_t irq_level_previous_ = 0;
  uint32_t irq_out_enable_ = 0;
  std::vector<std::function<void()>> tiu_writes_;
  // csrw of the window committed in this cycle, which a csrr of the same
  // register in this cycle already sees
  std::vector<std::pair<uint32_t, uint32_t>> tiu_commits_;
  int64_t tiu_commit_cycle_ = -1;
  uint32_t read_irq_register(uint32_t number);

  // VMEM ports, parity injection, APB events and DMA (system.cpp, dma.cpp)
  System sys_;
  Dma dma_;

  // Engine timing and events (dma.cpp, irq.cpp)
  uint32_t dma_first_error(const DmaChannel &channel, bool &timing);
  uint32_t dma_event_lines();
  void dma_timed_cycle();
  void dma_timed_finish();
  void dma_preroll();
  void dma_background_step();
  void dma_background_finish();
  uint32_t dma_timed_status(int number) const;
  void irq_out_update(int64_t cycle);
  bool irq_out_level_ = false;

  void vmem_access(bool store, uint32_t address, const std::vector<uint32_t> &bytes,
                   const std::vector<uint32_t> &written);
  void dmem_access(uint32_t address, int size, bool store);
  void system_kill(int64_t fault, bool precise);
  void system_cycle();
  void port_halves();
  void system_halt();
  void parity_checks();
  void drain_buffers();
  void apb_events();
  bool apb_write(uint32_t offset, uint32_t value, bool before_run, std::string &problem);
  bool apb_strobed_write(const ApbEvent &event, std::string &problem);
  bool dma_apb_write(uint32_t offset, uint32_t value, bool before_run, std::string &problem);
  bool dma_csr(uint32_t number) const;
  uint32_t dma_csr_read(uint32_t number);
  void dma_csr_write(uint32_t number, uint32_t value);
  void dma_cycle();
  void dma_finish();
  void dma_error(const DmaWrite &write, const std::string &text);
  void dma_apply(const DmaWrite &write);
  void dma_start(int number);
  uint32_t dma_status(int number) const;
  uint8_t dma_read(uint32_t endpoint, uint64_t address, bool &defined);
  void dma_write(uint32_t endpoint, uint64_t address, uint8_t value, bool defined);
  void dma_forget(const DmaChannel &channel);
  void dma_transfer(int number);
  bool dma_owns(uint32_t endpoint, uint64_t address, bool write) const;

  // ---------------------------------------------------------------------------
  // Debug counters (counters.cpp)
  // ---------------------------------------------------------------------------

  void counters_begin();
  void counters_end_cycle();
  void counters_halt();
  bool counters_halted() const;
  uint32_t counters_read(uint32_t number);
  void counters_csr_write(uint32_t number, uint32_t value);
  bool counters_apb_write(uint32_t offset, uint32_t value, bool before_run,
                          std::string &problem);
  void counters_dma_start(int number);
  bool counters_dma_beats(uint32_t &beats);

  Counters counters_;

  // ---------------------------------------------------------------------------
  // Run control from APB, breakpoints and watchpoints (debug.cpp)
  // ---------------------------------------------------------------------------

  bool debug_group(uint32_t offset) const;
  bool debug_reserved(uint32_t offset) const;
  void debug_register(uint32_t offset, uint32_t value);
  bool debug_apb_write(uint32_t offset, uint32_t value, bool before_run, std::string &problem);
  bool debug_apb_read(uint32_t offset, std::string &problem);
  void trace_apb_write(uint32_t offset, uint32_t value);
  bool trace_apb_read(uint32_t offset, uint32_t &value, std::string &problem);
  uint32_t halted_status() const;
  void debug_prepare();
  void debug_halt_reached();
  bool debug_finished() const;
  bool debug_blocks() const;
  bool debug_blocks_entry() const;
  bool debug_issue_block() const;
  void debug_request(uint32_t cause);
  void debug_open(int64_t cycle, bool again);
  void debug_after_trap();
  void debug_entry_taken();
  bool breakpoint_hit(int index, uint32_t pc, bool kernel) const;
  void debug_begin();
  void debug_end();
  void watch_access(bool vmem, bool store, const std::vector<uint32_t> &bytes);
  void debug_kill(int64_t fault, bool precise);

  uint32_t breakpoint_[DEBUG_BREAKPOINTS] = {};
  uint32_t watch_low_[DEBUG_WATCHPOINTS] = {};
  uint32_t watch_high_[DEBUG_WATCHPOINTS] = {};
  uint32_t watch_config_[DEBUG_WATCHPOINTS] = {};
  std::vector<ApbEvent> debug_writes_;
  std::vector<WatchHit> watch_hits_;
  uint32_t debug_cause_ = 0;
  bool debug_window_ = false;
  bool debug_again_ = false;
  bool debug_deferred_ = false;
  int64_t debug_cycle_ = -1;
  int64_t watch_block_ = -1;
  bool halted_ = false;
  int64_t last_halt_ = -1;
  int64_t final_halt_ = -1;
  int64_t last_start_ = 0;
  int64_t last_event_ = 0;
  int64_t restart_cycle_ = -1;
  int64_t run_release_ = -1;
  bool restart_step_ = false;
  bool step_armed_ = false;
  int64_t step_request_ = -1;
  int64_t halt_write_request_ = -1;
  bool breakpoint_masked_[2] = {};
  bool seq_issued_ = false;
  uint32_t seq_issued_pc_ = 0;

  // Loop program rules
  int64_t lp_csr_issue_[2] = {-100, -100};
  uint32_t lp_csr_ends_[2][2] = {};

  std::vector<Write> pending_;
  std::vector<ModelError> errors_;
  std::vector<std::string> log_;
  bool fatal_ = false;

  // Trace facts that the commit log does not carry (core.cpp)
  void trace_claim(int64_t cycle, bool trigger, const Kernel &kernel);
  void trace_state();
  std::vector<std::string> trace_log_;
  int trace_mode_ = -1;
  int trace_handler_ = -1;
  int64_t trace_rti_commit_ = -1;

  // Trace registers. TRC_ATID takes a write only while EN is clear and
  // STATUS.EMPTY is set, and EMPTY is known only before the first enable.
  uint32_t trace_ctrl_ = 0;
  uint32_t trace_sync_ = TRACE_SYNC_RESET;
  uint32_t trace_atid_ = TRACE_ATID_RESET;
  bool trace_atid_known_ = true;
  bool trace_enabled_ = false;
};

}  // namespace mvd

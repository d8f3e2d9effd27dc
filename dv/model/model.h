// -----------------------------------------------------------------------------
// model.h : cycle-exact reference model of the core
// -----------------------------------------------------------------------------

#pragma once

#include <cstdint>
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
constexpr uint32_t IMEM_BYTES = 0x10000;
constexpr uint32_t PC_MASK = 0x7FF;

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

  std::vector<uint8_t> dmem;
  std::vector<uint8_t> dmem_defined;
  std::vector<uint8_t> vmem;
  std::vector<uint8_t> vmem_defined;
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
  std::function<void(Arch &)> apply;
  std::string event;
};

struct ModelError {
  int64_t issue;
  std::string text;
};

struct Trap {
  bool active = false;
  bool decode = false;
  int64_t cycle = 0;
  uint32_t cause = 0;
  uint32_t pc = 0;
  uint32_t tval = 0;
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

  std::vector<std::string> messages;

  // The testbench runs its background DMA on channels 4 to 7
  void set_background(bool on) { sys_.background = on; }

 private:
  // Run control
  void kill_younger();
  void process_writes();
  void take_trap();
  void try_issue();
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

  // Reads with in-flight and definition checks
  bool pending_on(int key, bool skip_chain);
  void check_read(int key, bool skip_chain = false);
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

  void error(const std::string &text);
  void fatal(const std::string &text);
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

  // VMEM ports, parity injection, APB events and DMA (system.cpp, dma.cpp)
  System sys_;
  Dma dma_;
  void vmem_access(bool store, uint32_t address, const std::vector<uint32_t> &bytes,
                   const std::vector<uint32_t> &written);
  void dmem_access(uint32_t address, int size, bool store);
  void system_kill(int64_t fault);
  void system_cycle();
  void system_halt();
  void parity_checks();
  void drain_buffers();
  void apb_events();
  bool apb_write(uint32_t offset, uint32_t value, bool before_run, std::string &problem);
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

  std::vector<Write> pending_;
  std::vector<ModelError> errors_;
  std::vector<std::string> log_;
  bool fatal_ = false;
};

}  // namespace mvd

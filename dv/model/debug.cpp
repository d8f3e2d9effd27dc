// -----------------------------------------------------------------------------
// debug.cpp : run, halt, step, breakpoints and watchpoints
// -----------------------------------------------------------------------------

#include <algorithm>
#include <cstdio>

#include "model.h"

namespace mvd {

namespace {

constexpr uint32_t APB_ID = 0x000;
constexpr uint32_t APB_STATUS = 0x008;
constexpr uint32_t APB_TRAP_CAUSE = 0x00C;
constexpr uint32_t APB_TRAP_PC = 0x010;
constexpr uint32_t APB_TRAP_TVAL = 0x020;
constexpr uint32_t APB_BP_BASE = 0x040;
constexpr uint32_t APB_WP_BASE = 0x050;
constexpr uint32_t APB_WP_STRIDE = 0x10;
constexpr uint32_t APB_DBG_CAUSE = 0x070;
constexpr uint32_t CORE_ID = 0x4D564401;

constexpr uint32_t CTRL_RUN = 1u << 0;
constexpr uint32_t CTRL_HALT = 1u << 1;
constexpr uint32_t CTRL_STEP = 1u << 2;
constexpr uint32_t CTRL_TRAP_HALT = 1u << 3;

constexpr uint32_t BP_FIELDS = 0x800107FF;
constexpr uint32_t BP_KERNEL = 1u << 16;
constexpr uint32_t BP_EN = 1u << 31;
constexpr uint32_t WP_ADDRESS = 0x3FFFF;
constexpr uint32_t WP_READ = 1u << 0;
constexpr uint32_t WP_WRITE = 1u << 1;
constexpr uint32_t WP_VMEM = 1u << 2;

constexpr uint32_t CAUSE_BP = 0;
constexpr uint32_t CAUSE_WP = 4;
constexpr uint32_t CAUSE_STEP = 1u << 8;
constexpr uint32_t CAUSE_HALT = 1u << 9;

}  // namespace

// =============================================================================
// Debug registers
// =============================================================================

bool Model::debug_group(uint32_t offset) const {
  return offset >= APB_BP_BASE && offset <= APB_DBG_CAUSE;
}

void Model::debug_register(uint32_t offset, uint32_t value) {
  if (offset < APB_WP_BASE) {
    breakpoint_[(offset - APB_BP_BASE) / 4] = value & BP_FIELDS;
    return;
  }
  int index = int((offset - APB_WP_BASE) / APB_WP_STRIDE);
  switch ((offset - APB_WP_BASE) % APB_WP_STRIDE) {
    case 0x0: watch_low_[index] = value & WP_ADDRESS; break;
    case 0x4: watch_high_[index] = value & WP_ADDRESS; break;
    case 0x8: watch_config_[index] = value & (WP_READ | WP_WRITE | WP_VMEM); break;
    default: break;
  }
}

bool Model::debug_reserved(uint32_t offset) const {
  return offset == 0x05C || offset == 0x06C || (offset > 0x06C && offset < APB_DBG_CAUSE);
}

// =============================================================================
// APB writes
// =============================================================================

bool Model::debug_apb_write(uint32_t offset, uint32_t value, bool before_run,
                            std::string &problem) {
  if (debug_group(offset)) {
    if (debug_reserved(offset) || offset == APB_DBG_CAUSE) {
      problem = "APB write to a reserved or read-only word of the debug group";
      return false;
    }
    if (before_run)
      debug_register(offset, value);
    else
      debug_writes_.push_back({cycle_, offset, value});
    return true;
  }

  if (offset == APB_START_PC) {
    if (!before_run && !halted_) {
      problem = "START_PC write while the core runs is not modelled";
      return false;
    }
    start_pc_ = value & PC_MASK;
    apb_start_pc_ = start_pc_;
    return true;
  }

  // CTRL: TRAP_HALT takes the written value, and RUN wins over STEP
  if (before_run) {
    if (value & (CTRL_HALT | CTRL_STEP)) {
      problem = "CTRL.HALT and CTRL.STEP before RUN are not modelled";
      return false;
    }
    trap_halt_ = value & CTRL_TRAP_HALT;
    return true;
  }
  trap_halt_ = value & CTRL_TRAP_HALT;
  bool start = value & (CTRL_RUN | CTRL_STEP);
  bool halt = value & CTRL_HALT;
  if (!start && !halt) return true;
  if (halted_) {
    if (start) {
      restart_cycle_ = cycle_ + 1;
      restart_step_ = !(value & CTRL_RUN);
    }
    return true;
  }
  if (stop_issue_ || halt_issued_ || debug_window_ || entry_.active ||
      (trap_.active && trap_halt_)) {
    problem = "CTRL write of RUN, HALT or STEP while the core stops is not modelled";
    return false;
  }
  if (halt && !start) halt_write_request_ = cycle_ + 1;
  return true;
}

// =============================================================================
// APB reads
// =============================================================================

bool Model::debug_apb_read(uint32_t offset, std::string &problem) {
  bool state = offset != APB_ID && offset != APB_PARITY_INJECT && offset != APB_PARITY_INJ_HI &&
               !(debug_group(offset) && offset != APB_DBG_CAUSE);
  if (state && !(halted_ && cycle_ > last_halt_)) {
    problem = "APB read of a control register while the core runs is not modelled";
    return false;
  }

  uint32_t value = 0;
  if (debug_group(offset)) {
    if (debug_reserved(offset)) {
      problem = "APB read of a reserved word of the debug group";
      return false;
    }
    if (offset == APB_DBG_CAUSE) {
      value = debug_cause_;
    } else if (offset < APB_WP_BASE) {
      value = breakpoint_[(offset - APB_BP_BASE) / 4];
    } else {
      int index = int((offset - APB_WP_BASE) / APB_WP_STRIDE);
      uint32_t field = (offset - APB_WP_BASE) % APB_WP_STRIDE;
      value = field == 0 ? watch_low_[index] : field == 4 ? watch_high_[index]
                                                          : watch_config_[index];
    }
  } else {
    switch (offset) {
      case APB_ID: value = CORE_ID; break;
      case APB_CTRL: value = trap_halt_ ? CTRL_TRAP_HALT : 0; break;
      case APB_STATUS: value = halted_status(); break;
      case APB_TRAP_CAUSE: value = apb_trap_cause_; break;
      case APB_TRAP_PC: value = apb_trap_pc_; break;
      case APB_START_PC: value = start_pc_; break;
      case APB_TRAP_TVAL: value = apb_trap_tval_; break;
      case APB_PARITY_INJECT: value = uint32_t(sys_.parity_inject); break;
      case APB_PARITY_INJ_HI: value = uint32_t(sys_.parity_inject >> 32); break;
      default:
        problem = "APB read of an offset that the model does not follow";
        return false;
    }
  }

  char text[32];
  std::snprintf(text, sizeof text, "B %03x %08x", offset, value);
  log(cycle_, text);
  return true;
}

// A halt keeps the mode and the sequencer's kernel, and a trap ends both
uint32_t Model::halted_status() const {
  return 1u | (apb_trapped_ ? 4u : 0u) | (loose_ ? 8u : 0u) |
         (seq_.busy && !seq_.suspended ? 16u : 0u);
}

// =============================================================================
// Halt and end of the test
// =============================================================================

void Model::debug_halt_reached() {
  log(cycle_, "H");
  halted_ = true;
  stop_issue_ = true;
  halted_cycle_ = -1;
  last_halt_ = cycle_;
  start_pc_ = apb_start_pc_ & PC_MASK;
  if (cycle_ > last_start_) final_halt_ = cycle_;
}

// The test ends at the first halt after the last stimulus write of RUN or
// STEP, once every APB event has been performed
bool Model::debug_finished() const { return final_halt_ >= 0 && cycle_ >= last_event_; }

void Model::debug_prepare() {
  for (const ApbEvent &event : sys_.apb_events) {
    last_event_ = std::max(last_event_, event.cycle);
    if (!event.read && event.offset == APB_CTRL && (event.value & (CTRL_RUN | CTRL_STEP)))
      last_start_ = std::max(last_start_, event.cycle);
  }
  su_exempt_ = true;
  su_exempt_pc_ = pc_ & PC_MASK;
}

// =============================================================================
// Requests
// =============================================================================

void Model::debug_request(uint32_t cause) {
  debug_cause_ |= cause;
  if (debug_window_) return;
  if (entry_.active) {
    fatal("debug halt request in an interrupt window is not modelled");
    return;
  }
  if (stop_issue_ || halt_issued_) {
    fatal("debug halt request while the core stops is not modelled");
    return;
  }
  debug_window_ = true;
  debug_cycle_ = cycle_;
  halted_cycle_ = cycle_ + 6;
}

// A trap taken inside the window closes it. With TRAP_HALT the trap halts the
// core, and otherwise a new window opens after the entry, so the core halts at
// the handler's first packet.
void Model::debug_after_trap() {
  if (!debug_window_) return;
  if (trap_halt_) {
    debug_window_ = false;
    return;
  }
  debug_cycle_ = cycle_;
  halted_cycle_ = cycle_ + 6;
}

bool Model::breakpoint_hit(int index, uint32_t pc, bool kernel) const {
  uint32_t entry = breakpoint_[index];
  return (entry & BP_EN) && bool(entry & BP_KERNEL) == kernel && (entry & PC_MASK) == pc;
}

void Model::debug_begin() {
  if (cycle_ == 0) debug_prepare();

  for (const ApbEvent &write : debug_writes_) debug_register(write.offset, write.value);
  debug_writes_.clear();

  // RUN or STEP reaches the front end, and both streams may issue two cycles
  // later
  if (cycle_ == restart_cycle_) {
    halted_ = false;
    stop_issue_ = false;
    halt_issued_ = false;
    apb_trapped_ = false;
    debug_cause_ = 0;
    pc_ = start_pc_ & PC_MASK;
    next_issue_ = cycle_ + 2;
    su_exempt_ = true;
    su_exempt_pc_ = pc_;
    seq_exempt_ = seq_.busy && !seq_.suspended;
    seq_exempt_pc_ = seq_.pc & PC_MASK;
    if (seq_exempt_) seq_.next_issue = std::max(seq_.next_issue, cycle_ + 2);
    step_armed_ = restart_step_;
    restart_cycle_ = -1;
  }

  // Boundary at the end of the window's third cycle
  if (debug_window_ && cycle_ == debug_cycle_ + 3) {
    debug_window_ = false;
    stop_issue_ = true;
    apb_start_pc_ = pc_ & PC_MASK;
  }
  if (halted_ || stop_issue_) return;

  // A window opened in this cycle does not stop a breakpoint of this cycle
  bool open = stream_blocked();
  uint32_t cause = 0;
  if (cycle_ == halt_write_request_) cause |= CAUSE_HALT;
  if (cycle_ == step_request_) cause |= CAUSE_STEP;

  std::vector<WatchHit> waiting;
  for (const WatchHit &hit : watch_hits_) {
    if (hit.issue + 3 > cycle_) {
      waiting.push_back(hit);
      continue;
    }
    bool cancelled = trap_.active && !trap_.decode && trap_.cycle <= hit.issue;
    if (!cancelled) cause |= hit.bits << CAUSE_WP;
  }
  watch_hits_.swap(waiting);

  if (!open && cycle_ >= next_issue_ && !(su_exempt_ && (pc_ & PC_MASK) == su_exempt_pc_))
    for (int index = 0; index < DEBUG_BREAKPOINTS; ++index)
      if (breakpoint_hit(index, pc_ & PC_MASK, false)) cause |= 1u << (CAUSE_BP + index);
  uint32_t kernel_pc = seq_.pc & PC_MASK;
  if (!open && seq_.busy && !seq_.suspended && cycle_ >= seq_.next_issue &&
      !(seq_exempt_ && kernel_pc == seq_exempt_pc_))
    for (int index = 0; index < DEBUG_BREAKPOINTS; ++index)
      if (breakpoint_hit(index, kernel_pc, true)) cause |= 1u << (CAUSE_BP + index);

  if (cause) debug_request(cause);
}

// Issue of this cycle ends an exemption and arms the request of a step
void Model::debug_end() {
  if (su_issued_ && su_exempt_ && !su_issues_.empty() && su_issues_.back().second == su_exempt_pc_)
    su_exempt_ = false;
  if (seq_issued_ && seq_exempt_ && seq_issued_pc_ == seq_exempt_pc_) seq_exempt_ = false;
  if (step_armed_ && (su_issued_ || seq_issued_)) {
    step_armed_ = false;
    step_request_ = cycle_ + 1;
  }
  seq_issued_ = false;
}

// =============================================================================
// Watchpoints
// =============================================================================

// Every byte of the access counts, whatever the predicate
void Model::watch_access(bool vmem, bool store, const std::vector<uint32_t> &bytes) {
  uint32_t hits = 0;
  for (int index = 0; index < DEBUG_WATCHPOINTS; ++index) {
    uint32_t config = watch_config_[index];
    if (bool(config & WP_VMEM) != vmem) continue;
    if (!(config & (store ? WP_WRITE : WP_READ))) continue;
    for (uint32_t where : bytes) {
      if (where >= watch_low_[index] && where <= watch_high_[index]) {
        hits |= 1u << index;
        break;
      }
    }
  }
  if (hits) watch_hits_.push_back({issue_, hits});
}

void Model::debug_kill(int64_t fault, bool precise) {
  auto younger = [fault, precise](const WatchHit &hit) {
    return hit.issue > fault || (hit.issue == fault && precise);
  };
  watch_hits_.erase(std::remove_if(watch_hits_.begin(), watch_hits_.end(), younger),
                    watch_hits_.end());
}

}  // namespace mvd

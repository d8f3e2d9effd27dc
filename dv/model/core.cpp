// -----------------------------------------------------------------------------
// core.cpp : issue, timing, traps and the in-flight checker
// -----------------------------------------------------------------------------

#include <algorithm>
#include <cstdio>

#include "arith.h"
#include "keys.h"
#include "model.h"
#include "units.h"

namespace mvd {

Model::Model(int lanes) : lanes_(lanes), vbytes_(lanes * 4) {
  vis_.dmem.assign(DMEM_BYTES, 0);
  vis_.dmem_defined.assign(DMEM_BYTES, 0);
  vis_.vmem.assign(VMEM_BYTES, 0);
  vis_.vmem_defined.assign(VMEM_BYTES, 0);
  for (auto &field : vis_.va)
    for (auto &value : field) value = 0;
  vis_.sreg_defined[0] = true;
  vis_.pred[0] = true;
  for (int k = 0; k < VLEN_MAX; ++k) vis_.vpred[0][k] = 1;
  com_ = vis_;
  imem_.assign(IMEM_BYTES, 0);
  imem_defined_.assign(IMEM_BYTES, 0);
  for (auto &tag : ibuf_tag_) tag = -1;
}

// =============================================================================
// Messages and log
// =============================================================================

void Model::error(const std::string &text) {
  char head[64];
  std::snprintf(head, sizeof head, "cycle %lld pc %03x: ", (long long)issue_, issue_pc_);
  errors_.push_back({issue_, head + text});
}

void Model::fatal(const std::string &text) {
  char head[64];
  std::snprintf(head, sizeof head, "cycle %lld pc %03x: ", (long long)cycle_, pc_);
  messages.push_back(head + text);
  fatal_ = true;
}

void Model::log(int64_t cycle, const std::string &body) {
  char head[16];
  std::snprintf(head, sizeof head, "%08lld ", (long long)cycle);
  log_.push_back(head + body);
}

// =============================================================================
// Trace facts
// =============================================================================

// A kernel claim by start_l or by a trigger entry, in the cycle of the claim
void Model::trace_claim(int64_t cycle, bool trigger, const Kernel &kernel) {
  char text[48];
  std::snprintf(text, sizeof text, "%08lld K %d %03x %02x", (long long)cycle, trigger ? 1 : 0,
                kernel.start & PC_MASK, kernel.count & 0x7F);
  trace_log_.push_back(text);
}

// STATUS.MODE and STATUS.HANDLER as they stand at the start of the cycle,
// logged when either changes. The model leaves tight mode when it decides an
// interrupt and sets HANDLER a cycle after the boundary, and no packet issues
// in between, so the entry is logged at its boundary instead. HANDLER is the
// committed one, and rti writes it at the end of its commit cycle.
void Model::trace_state() {
  bool before_boundary = entry_.active && cycle_ <= entry_.cycle + 2;
  bool after_boundary = entry_.active && cycle_ == entry_.cycle + 3;
  int mode = before_boundary ? entry_.was_loose : loose_;
  int handler = after_boundary ? 1 : int((com_.status >> 2) & 1u);
  if (cycle_ == trace_rti_commit_ && trace_handler_ >= 0) handler = trace_handler_;
  if (mode == trace_mode_ && handler == trace_handler_) return;
  trace_mode_ = mode;
  trace_handler_ = handler;
  char text[32];
  std::snprintf(text, sizeof text, "%08lld M %d %d", (long long)cycle_, mode, handler);
  trace_log_.push_back(text);
}

std::string Model::key_name(int key) const {
  char text[48];
  if (key >= K_VMEM)
    std::snprintf(text, sizeof text, "VMEM byte 0x%05x", key - K_VMEM);
  else if (key >= K_DMEM)
    std::snprintf(text, sizeof text, "DMEM byte 0x%04x", key - K_DMEM);
  else if (key >= K_CSR)
    std::snprintf(text, sizeof text, "CSR 0x%03x", key - K_CSR);
  else if (key >= K_TMEM && key < K_TMEM + TEMPLATES)
    std::snprintf(text, sizeof text, "template %d", key - K_TMEM);
  else if (key >= K_MMRF && key < K_MMRF + 256)
    std::snprintf(text, sizeof text, "MMRF word %d,%d", (key - K_MMRF) / 16, (key - K_MMRF) % 16);
  else if (key == K_STICKY)
    std::snprintf(text, sizeof text, "sticky magnitude");
  else if (key >= K_LOOP + 2)
    std::snprintf(text, sizeof text, "SLP%d", key - K_LOOP - 2);
  else if (key >= K_LOOP)
    std::snprintf(text, sizeof text, "LP%d", key - K_LOOP);
  else if (key >= K_ACC)
    std::snprintf(text, sizeof text, "acc%d", key - K_ACC);
  else if (key >= K_VPRED)
    std::snprintf(text, sizeof text, "vp%d", key - K_VPRED);
  else if (key >= K_VREG)
    std::snprintf(text, sizeof text, "v%d", key - K_VREG);
  else if (key >= K_PRED)
    std::snprintf(text, sizeof text, "p%d", key - K_PRED);
  else
    std::snprintf(text, sizeof text, "r%d", key);
  return text;
}

// =============================================================================
// In-flight checks and reads
// =============================================================================

bool Model::pending_on(int key, bool skip_chain) {
  for (const Write &write : pending_) {
    if (write.ready <= issue_) continue;
    if (skip_chain && write.chain) continue;
    if (std::find(write.keys.begin(), write.keys.end(), key) != write.keys.end()) return true;
  }
  return false;
}

void Model::check_read(int key, bool skip_chain) {
  if (pending_on(key, skip_chain)) error("in-flight read of " + key_name(key));
}

// Fetch evaluates an END before its packet issues, so the loop write of the
// END packet itself is not a write in flight for that evaluation
void Model::check_loop_read(int key) {
  for (const Write &write : pending_) {
    if (write.ready <= issue_ || write.issue == issue_) continue;
    if (std::find(write.keys.begin(), write.keys.end(), key) != write.keys.end()) {
      error("in-flight read of " + key_name(key));
      return;
    }
  }
}

uint32_t Model::read_sreg(int index) {
  if (index == 0) return 0;
  check_read(K_SREG + index);
  if (!vis_.sreg_defined[index]) error("read of undefined " + key_name(K_SREG + index));
  return vis_.sreg[index];
}

bool Model::read_pred(int index) {
  if (index == 0) return true;
  check_read(K_PRED + index);
  return vis_.pred[index];
}

bool Model::slot_predicate(uint32_t word) {
  bool negate = (word >> 25) & 1;
  int index = (word >> 22) & 7;
  return read_pred(index) != negate;
}

void Model::vpred_mask(int index, bool *mask) {
  if (index != 0) check_read(K_VPRED + index);
  for (int k = 0; k < VLEN_MAX; ++k) mask[k] = k < vbytes_ && vis_.vpred[index][k];
}

const uint8_t *Model::read_vreg(int index, const bool *needed) {
  check_read(K_VREG + index);
  for (int k = 0; k < vbytes_; ++k) {
    if (needed[k] && !vis_.vreg_defined[index][k]) {
      error("read of undefined bytes of " + key_name(K_VREG + index));
      break;
    }
  }
  return vis_.vreg[index];
}

uint32_t Model::lane_word(const uint8_t *bytes, int lane) {
  return uint32_t(bytes[4 * lane]) | (uint32_t(bytes[4 * lane + 1]) << 8) |
         (uint32_t(bytes[4 * lane + 2]) << 16) | (uint32_t(bytes[4 * lane + 3]) << 24);
}

// =============================================================================
// Writes
// =============================================================================

void Model::emit(Write write) {
  write.issue = issue_;
  write.stream = stream_;
  if (write.ready == 0) write.ready = write.vis;
  packet_writes_.push_back(std::move(write));
}

void Model::queue_packet_writes() {
  for (size_t index = 0; index < packet_writes_.size(); ++index) {
    Write &write = packet_writes_[index];
    for (int key : write.keys) {
      bool clash = false;
      for (const Write &older : pending_) {
        if (older.ready <= issue_ || (older.chain && write.chain)) continue;
        if (std::find(older.keys.begin(), older.keys.end(), key) != older.keys.end()) clash = true;
      }
      for (size_t other = 0; other < index; ++other) {
        const Write &sibling = packet_writes_[other];
        if (sibling.chain && write.chain) continue;
        if (std::find(sibling.keys.begin(), sibling.keys.end(), key) != sibling.keys.end())
          clash = true;
      }
      if (clash) {
        error("write of " + key_name(key) + " while a write to it is in flight");
        break;
      }
    }
  }
  for (Write &write : packet_writes_) {
    if (write.vis <= issue_) {
      write.apply(vis_);
      write.vis_applied = true;
    }
    pending_.push_back(std::move(write));
  }
  packet_writes_.clear();
}

void Model::write_sreg(int index, uint32_t value, int latency) {
  if (index == 0) return;
  Write write;
  write.vis = issue_ + latency;
  write.commit = issue_ + std::max(latency, 4);
  write.keys = {K_SREG + index};
  write.apply = [index, value](Arch &state) {
    state.sreg[index] = value;
    state.sreg_defined[index] = true;
  };
  char text[32];
  std::snprintf(text, sizeof text, "R %02x %08x", index, value);
  write.event = text;
  emit(std::move(write));
}

void Model::write_pred(int index, bool value) {
  if (index == 0) return;
  Write write;
  write.vis = issue_ + 1;
  write.commit = issue_ + 4;
  write.keys = {K_PRED + index};
  write.apply = [index, value](Arch &state) { state.pred[index] = value; };
  char text[16];
  std::snprintf(text, sizeof text, "P %x %x", index, value ? 1 : 0);
  write.event = text;
  emit(std::move(write));
}

static std::string hex_bytes(const uint8_t *bytes, const bool *mask) {
  std::string text;
  char pair[4];
  for (int k = VLEN_MAX - 1; k >= 0; --k) {
    std::snprintf(pair, sizeof pair, "%02x", mask[k] ? bytes[k] : 0);
    text += pair;
  }
  return text;
}

static uint64_t mask_bits(const bool *mask) {
  uint64_t bits = 0;
  for (int k = 0; k < VLEN_MAX; ++k)
    if (mask[k]) bits |= 1ULL << k;
  return bits;
}

void Model::write_vreg(int index, const uint8_t *bytes, const bool *mask, int latency) {
  if (!mask_bits(mask)) return;
  Write write;
  write.vis = issue_ + latency;
  write.commit = issue_ + std::max(latency, 4);
  write.keys = {K_VREG + index};
  std::vector<uint8_t> data(bytes, bytes + VLEN_MAX);
  std::vector<uint8_t> enable(mask, mask + VLEN_MAX);
  write.apply = [index, data, enable](Arch &state) {
    for (int k = 0; k < VLEN_MAX; ++k) {
      if (!enable[k]) continue;
      state.vreg[index][k] = data[k];
      state.vreg_defined[index][k] = true;
    }
  };
  char head[48];
  std::snprintf(head, sizeof head, "V %02x %016llx ", index, (unsigned long long)mask_bits(mask));
  write.event = head + hex_bytes(bytes, mask);
  emit(std::move(write));
}

void Model::write_vpred(int index, const uint8_t *bits, const bool *mask) {
  if (index == 0) return;
  Write write;
  write.vis = issue_ + 4;
  write.commit = issue_ + 4;
  write.keys = {K_VPRED + index};
  std::vector<uint8_t> data(bits, bits + VLEN_MAX);
  std::vector<uint8_t> enable(mask, mask + VLEN_MAX);
  write.apply = [index, data, enable](Arch &state) {
    for (int k = 0; k < VLEN_MAX; ++k)
      if (enable[k]) state.vpred[index][k] = data[k];
  };
  uint64_t value = 0;
  for (int k = 0; k < VLEN_MAX; ++k)
    if (mask[k] && bits[k]) value |= 1ULL << k;
  char text[64];
  std::snprintf(text, sizeof text, "Q %x %016llx %016llx", index,
                (unsigned long long)mask_bits(mask), (unsigned long long)value);
  write.event = text;
  emit(std::move(write));
}

void Model::write_va_addr(int index, uint32_t value) {
  value &= 0x3FFFF;
  Write write;
  write.vis = issue_ + 1;
  write.commit = issue_ + 4;
  write.keys = {K_CSR + 0x040 + index};
  write.apply = [index, value](Arch &state) { state.va[VA_ADDR][index] = value; };
  char text[32];
  std::snprintf(text, sizeof text, "C %03x %08x", 0x040 + index, value);
  write.event = text;
  emit(std::move(write));
}

// =============================================================================
// Run control
// =============================================================================

void Model::kill_younger() {
  // A precise trap cancels every packet of both streams from its own cycle. A
  // decode trap cancels nothing, because its packet never issued.
  int64_t fault = trap_.cycle;
  bool precise = !trap_.decode;
  auto younger = [fault, precise](int64_t issue, int) {
    return issue > fault || (issue == fault && precise);
  };
  std::vector<Write> kept;
  for (Write &write : pending_)
    if (!younger(write.issue, write.stream)) kept.push_back(std::move(write));
  pending_.swap(kept);

  std::vector<ModelError> errors;
  for (ModelError &entry : errors_)
    if (entry.issue <= fault) errors.push_back(entry);
  errors_.swap(errors);

  system_kill(fault, precise);
  debug_kill(fault, precise);

  std::vector<int64_t> issues;
  for (int64_t cycle : vector_issues_)
    if (!younger(cycle, 0)) issues.push_back(cycle);
  vector_issues_.swap(issues);

  // A cancelled write of SC0, SC1 or BEXP no longer delays a csrr
  for (int index = 0; index < 3; ++index) {
    bfp_csr_commit_[index] = -1;
    for (const Write &write : pending_)
      for (int key : write.keys)
        if (key == K_CSR + 0x008 + index)
          bfp_csr_commit_[index] = std::max(bfp_csr_commit_[index], write.commit);
  }
}

void Model::process_writes() {
  std::vector<Write> kept;
  for (Write &write : pending_) {
    if (!write.vis_applied && write.vis <= cycle_) {
      write.apply(vis_);
      write.vis_applied = true;
    }
    if (write.commit <= cycle_) {
      write.apply(com_);
      if (!write.event.empty()) log(cycle_, write.event);
    } else {
      kept.push_back(std::move(write));
    }
  }
  pending_.swap(kept);
}

// The T event of a kernel packet carries the SU's next unissued PC, which is
// known only once the younger SU packets are cancelled
uint32_t Model::su_resume_pc(int64_t after) const {
  for (const auto &issued : su_issues_)
    if (issued.first > after) return issued.second;
  return pc_ & PC_MASK;
}

void Model::raise_trap(bool decode, uint32_t cause, uint32_t pc, uint32_t tval) {
  if (trap_.active) return;
  trap_ = {true, decode, issue_, cause, pc, tval, stream_};
}

void Model::take_trap() {
  uint32_t pc = trap_.stream == 0 ? trap_.pc
                                  : su_resume_pc(trap_.decode ? trap_.cycle : trap_.cycle - 1);
  char text[32];
  std::snprintf(text, sizeof text, "T %02x %03x %08x", trap_.cause, pc, trap_.tval);
  log(trap_.cycle + 3, text);

  // Mode of the faulting packet, before any younger mode change
  std::vector<std::pair<int64_t, bool>> changes;
  bool loose = loose_;
  for (auto it = mode_changes_.rbegin(); it != mode_changes_.rend(); ++it)
    if (it->first >= trap_.cycle) loose = !it->second;
  for (auto &change : mode_changes_)
    if (change.first < trap_.cycle) changes.push_back(change);
  mode_changes_.swap(changes);
  loose_ = loose;

  // A cancelled start_l, rti or kernel end leaves the sequencer as it was
  if (!trap_.decode) {
    for (const auto &saved : sequencer_undo_) {
      if (saved.first < trap_.cycle) continue;
      seq_ = saved.second;
      break;
    }
  }
  sequencer_undo_.clear();

  // The SU packet beside a kernel decode trap committed in this cycle, so the
  // entry starts from STATUS as that packet left it, IE and HANDLER of an rti
  // included, and writes EPC and ESTATUS over its writes. Its write of ESEQ
  // stays, because a trap writes no ESEQ. HANDLER is set only when the handler
  // is entered, so a trap that halts the core keeps it. A precise trap cancels
  // an rti of its own packet or a younger one, whose restore the visible
  // STATUS holds from r + 1, so STATUS is read from the committed state.
  vis_ = com_;
  uint32_t status = status_value();

  // A window cancels a start at the end of D + 2, so a precise trap whose
  // boundary is there still finds the claim in the sequencer
  if (!trap_.decode && trap_.cycle + 3 == trigger_window_end_) status |= 8u;
  if (!trap_.decode && trace_rti_commit_ >= trap_.cycle + 4) trace_rti_commit_ = -1;
  for (Arch *state : {&vis_, &com_}) {
    state->cause = trap_.cause;
    state->tval = trap_.tval;
    state->epc = pc;
    state->estatus = status;
    state->status = (state->status & ~1u) | (trap_halt_ ? 0u : 4u);
  }
  if (!seq_.suspended) seq_.busy = false;
  if (trigger_claim_ >= 0 && cycle_ <= trigger_first_) {
    trigger_late(trigger_claim_);
    trigger_claim_ = -1;
  }
  if (loose_) mode_changes_.push_back({cycle_, false});
  loose_ = false;

  halt_issued_ = false;
  stop_issue_ = false;
  irq_block_ = false;
  apb_trap_cause_ = trap_.cause;
  apb_trap_pc_ = pc;
  apb_trap_tval_ = trap_.tval;
  if (trap_halt_) {
    halted_cycle_ = trap_.cycle + 7;
    stop_issue_ = true;
    apb_trapped_ = true;
    apb_start_pc_ = pc;
  } else {
    halted_cycle_ = -1;
    pc_ = com_.tvec & PC_MASK;
    next_issue_ = trap_.cycle + 6;
  }
  trap_.active = false;
  debug_after_trap();
}

int Model::run(int64_t max_cycles) {
  pc_ = start_pc_ & PC_MASK;
  dma_preroll();
  counters_begin();
  for (cycle_ = 0;; ++cycle_) {
    if (cycle_ > max_cycles) {
      char text[96];
      std::snprintf(text, sizeof text, "watchdog: no halt within %lld cycles",
                    (long long)max_cycles);
      messages.push_back(text);
      for (const ModelError &entry : errors_) messages.push_back(entry.text);
      return EXIT_WATCHDOG;
    }

    status_at_start_ = com_.status;
    bool kill = trap_.active && cycle_ == trap_.cycle + 4;
    if (kill) kill_younger();
    process_writes();
    if (kill) take_trap();
    exec_axi_events();
    if (entry_.active && cycle_ == entry_.cycle + 4) irq_finish_entry();
    system_cycle();
    irq_confirm_entry();

    // Every halt is logged, and the APB view is read once the last one has
    // come and every APB event has been performed
    if (cycle_ == halted_cycle_) debug_halt_reached();
    if (debug_finished()) {
      char text[48];
      std::snprintf(text, sizeof text, "S %02x %02x %03x %08x %03x", halted_status(),
                    apb_trap_cause_, apb_trap_pc_, apb_trap_tval_, start_pc_);
      log(final_halt_, text);
      system_halt();
      counters_halt();
      break;
    }

    if (entry_.active && cycle_ == entry_.cycle + 3)
      pc_ = (com_.ivec + 4 * uint32_t(entry_.line)) & PC_MASK;

    trace_state();
    debug_begin();
    if (fatal_) break;
    irq_sample();
    irq_decide();
    trigger_step();
    try_issue();
    debug_end();
    fetch_step();
    trigger_prefetch_step();
    prefetch_step();
    tiu_end_cycle();
    counters_end_cycle();
    if (fatal_) break;
  }

  for (const ModelError &entry : errors_) messages.push_back(entry.text);
  return (fatal_ || !errors_.empty()) ? EXIT_PROGRAM_ERROR : EXIT_HALTED;
}

bool Model::stream_blocked() const {
  if (halt_issued_ || stop_issue_ || entry_.active || irq_block_ || debug_issue_block()) return true;
  if (!trap_.active) return false;
  return trap_.decode ? cycle_ > trap_.cycle : cycle_ > trap_.cycle + 3;
}

void Model::try_issue() {
  seq_busy_at_start_ = seq_.busy && !seq_.suspended;
  startl_waits_copy_ = false;
  su_issued_ = false;
  su_decode_trap_ = false;
  seq_pop_hold_ = false;
  seq_decode_trap_ = false;
  bool su_held = false;
  int reason = 0;
  uint32_t held_pc = pc_;

  // A halt or trap of this cycle's SU packet stops only later packets
  bool blocked = stream_blocked();
  if (!blocked && cycle_ >= next_issue_) su_issue(su_held, reason);
  if (fatal_) return;
  sequencer_refill();
  if (!blocked) sequencer_issue();
  rti_end_kernel();

  // Neither side can move again
  bool deadlock = su_held && (reason == 1 || reason == 2) && seq_held_on_pop_;
  bool armed = false;
  for (const TriggerEntry &entry : trigger_) armed |= entry.armed && entry.arm_cycle < cycle_;
  armed |= trigger_claim_ >= 0;
  bool idle = !seq_busy_at_start_;
  deadlock |= su_held && reason == 3 && (idle || seq_.suspended) && !(loose_ && idle && armed);
  bool coupling_trap = deadlock && !trap_.active;
  if (coupling_trap) {
    issue_ = cycle_;
    issue_pc_ = held_pc;
    stream_ = 0;
    raise_trap(true, TRAP_COUPLING, held_pc, 0);
  }

  // Hold counters. A decode trap of either stream, COUPLING included, makes
  // the cycle a hold of neither stream.
  if (su_decode_trap_ || seq_decode_trap_ || coupling_trap) return;
  if (su_held) {
    static const int hold_counter[4] = {-1, CNT_HOLD_WAIT, CNT_HOLD_START, CNT_HOLD_PUSH};
    if (reason >= 1 && reason <= 3) counters_.now[hold_counter[reason]] = 1;
  }
  if (seq_pop_hold_) counters_.now[CNT_HOLD_POP] = 1;
}

void Model::su_issue(bool &held, int &reason) {
  stream_ = 0;
  uint32_t base = (pc_ & PC_MASK) * 32;
  uint32_t slots[8];
  for (int slot = 0; slot < 8; ++slot) {
    uint32_t word = 0;
    for (int byte = 0; byte < 4; ++byte) {
      uint32_t address = base + 4 * slot + byte;
      if (!imem_defined_[address]) {
        fatal("fetch of an undefined IMEM packet");
        return;
      }
      word |= uint32_t(imem_[address]) << (8 * byte);
    }
    slots[slot] = word;
  }

  issue_ = cycle_;
  issue_pc_ = pc_;

  uint32_t cause = decode_cause(slots);
  uint32_t coupling = coupling_cause(slots);
  if (coupling && (!cause || coupling < cause)) cause = coupling;
  if (cause) {
    raise_trap(true, cause, pc_, 0);
    su_decode_trap_ = true;
    return;
  }

  // A held cycle has not issued, so drop what its predicate reads reported
  if (su_hold(slots, reason)) {
    while (!errors_.empty() && errors_.back().issue == issue_) errors_.pop_back();
    held = true;
    return;
  }

  char text[16];
  std::snprintf(text, sizeof text, "I 0 %03x", pc_);
  log(cycle_, text);
  counters_.now[CNT_ISSUE_SU] = 1;
  su_issued_ = true;
  su_issues_.push_back({cycle_, pc_ & PC_MASK});
  if (su_issues_.size() > 8) su_issues_.erase(su_issues_.begin());
  if (slots[4] || slots[5] || slots[6] || slots[7]) vector_issues_.push_back(cycle_);
  if (vector_issues_.size() > 16) vector_issues_.erase(vector_issues_.begin());
  check_lp_csr_fetch(pc_ & PC_MASK);

  execute(slots);
}

void Model::execute(const uint32_t *slots) {
  branch_taken_ = false;
  precise_cause_ = 0;
  precise_tval_ = 0;
  halt_request_ = false;
  for (auto &lane : packet_sticky_) lane = 0;

  // The literal trig.arm carries its time in S0 and S1
  bool literal = (slots[3] >> 26) == 0x10;
  if (!literal) {
    exec_scalar(0, slots[0]);
    exec_scalar(1, slots[1]);
  }
  exec_sls(slots[2]);
  if (literal)
    exec_trigger(slots[3], uint64_t(slots[0]) | (uint64_t(slots[1]) << 32));
  else
    exec_ctl(slots[3]);
  exec_vector(4, slots[4], slots);
  exec_vector(5, slots[5], slots);
  exec_vbfp(slots[4]);
  exec_vbfp(slots[5]);
  exec_vl(6, slots[6]);
  exec_vl(7, slots[7]);
  queue_packet_writes();

  if (precise_cause_) raise_trap(false, precise_cause_, issue_pc_, precise_tval_);

  if (branch_taken_) {
    pc_ = branch_target_ & PC_MASK;
    next_issue_ = issue_ + 3;
    return;
  }

  // Zero-overhead loops, inner loop first
  uint32_t next = (issue_pc_ + 1) & PC_MASK;
  for (int lid = 1; lid >= 0; --lid) {
    Loop &loop = vis_.loop[lid];
    if (!loop.active || loop.end != issue_pc_) continue;
    check_loop_read(K_LOOP + lid);
    Loop updated = loop;
    if (loop_end_step(updated)) next = loop.start;
    loop = updated;
    Write write;
    write.issue = issue_;
    write.vis = issue_;
    write.commit = issue_ + 4;
    write.ready = issue_;
    write.vis_applied = true;
    write.apply = [lid, updated](Arch &state) { state.loop[lid] = updated; };
    pending_.push_back(std::move(write));
    if (updated.active) break;
  }

  // A halt takes no branch, so its own END is evaluated and RUN resumes at
  // START while passes remain
  if (halt_request_) {
    halt_issued_ = true;
    halted_cycle_ = issue_ + 7;
    apb_start_pc_ = next;
    return;
  }
  pc_ = next;
}

}  // namespace mvd

// -----------------------------------------------------------------------------
// irq.cpp : interrupt entry, TIU registers and the trigger queue
// -----------------------------------------------------------------------------

#include <cstdio>

#include "keys.h"
#include "model.h"
#include "units.h"

namespace mvd {

namespace {

// Index of the lowest set bit of a non-zero mask, which is the highest
// priority line and the lowest due trigger entry
int lowest_set(uint32_t mask) {
  int index = 0;
  while (!((mask >> index) & 1u)) ++index;
  return index;
}

// IRQ window registers, CSR numbers
constexpr uint32_t CSR_IRQ_PENDING = 0x200;
constexpr uint32_t CSR_IRQ_ENABLE = 0x201;
constexpr uint32_t CSR_IRQ_SET = 0x202;
constexpr uint32_t CSR_IRQ_NEXT = 0x203;
constexpr uint32_t CSR_IRQ_OUT_EN = 0x204;
constexpr uint32_t CSR_IRQ_LINES = 0x205;
constexpr uint32_t CSR_TRIG_ARMED = 0x208;
constexpr uint32_t CSR_TRIG_ARM = 0x209;
constexpr uint32_t CSR_TRIG_DISARM = 0x20A;
constexpr uint32_t CSR_TRIG_LATE = 0x20B;
constexpr uint32_t CSR_TRIG_ENTRY = 0x210;
constexpr uint32_t CSR_TRIG_LATE_TIME = 0x230;

}  // namespace

// =============================================================================
// Interrupt lines
// =============================================================================

void Model::irq_sample() {
  uint32_t previous = irq_level_;
  while (stim_next_ < stim_.size() && stim_[stim_next_].cycle <= cycle_) {
    const StimEvent &event = stim_[stim_next_++];
    if (event.is_time) {
      time_base_ = event.value;
      time_step_ = event.step;
      time_start_ = event.cycle;
    } else if (event.level) {
      irq_level_ |= 1u << event.line;
    } else {
      irq_level_ &= ~(1u << event.line);
    }
  }
  irq_rising_ = irq_level_ & ~previous;
}

// A csrw of STATUS counts from the cycle after its issue and an rti at its
// commit, so the youngest csrw still in flight wins over the committed IE
bool Model::accept_ie() const {
  for (auto write = pending_.rbegin(); write != pending_.rend(); ++write)
    if (write->status_ie >= 0 && write->issue < cycle_) return write->status_ie != 0;
  return com_.status & 1u;
}

// The streams stop in the cycle after the line is sampled, and the entry
// state is written once every older CSR write has committed
void Model::irq_decide() {
  if (entry_.active || halt_issued_ || stop_issue_ || debug_blocks_entry()) return;
  if (!accept_ie()) return;
  uint32_t ready = irq_pending_ & irq_enable_;
  if (!ready) return;

  // The request stops both streams even when an older trap is on its way,
  // and that trap then takes the boundary while the line stays pending
  if (trap_.active) {
    irq_block_ = true;
    return;
  }
  int line = lowest_set(ready);
  if (trigger_claim_ >= 0 && cycle_ <= trigger_first_) {
    entry_.active = true;
    trigger_cancel();
    entry_.active = false;
  }

  entry_ = {};
  entry_.active = true;
  entry_.cycle = cycle_;
  entry_.line = line;
  entry_.epc = pc_ & PC_MASK;

  // The packet of the cycle before commits after the entry, so its write of
  // IE, which acceptance has already seen, goes to ESTATUS
  entry_.estatus = status_value() | 1u;
  // ESEQ names the running or the already suspended kernel
  if (seq_.busy) {
    uint32_t count = seq_.kernel.count & 0x7F;
    entry_.eseq = (seq_.pc & PC_MASK) | (1u << 11) |
                  (((seq_.kernel.start & PC_MASK) << 7 | count) << 12);
    entry_.suspended_kernel = !seq_.suspended;
    seq_.suspended = true;
  }
  irq_pending_ &= ~(1u << line);
  entry_.was_loose = loose_;
  if (loose_) mode_changes_.push_back({cycle_, false});
  loose_ = false;
}

// A trap of the interrupted context raised up to the cycle in which the entry
// would be logged (the line's T + 3) takes the boundary instead, and the line
// stays pending
void Model::irq_confirm_entry() {
  if (!entry_.active || cycle_ > entry_.cycle + 2) return;
  if (trap_.active) {
    irq_pending_ |= 1u << entry_.line;
    if (entry_.suspended_kernel) seq_.suspended = false;
    if (entry_.was_loose) {
      loose_ = true;
      if (!mode_changes_.empty() && mode_changes_.back().first == entry_.cycle)
        mode_changes_.pop_back();
    }
    entry_.active = false;
    irq_block_ = true;
    return;
  }
  if (cycle_ == entry_.cycle + 2) {
    char text[32];
    std::snprintf(text, sizeof text, "T %02x %03x %08x", 0x20 + entry_.line, entry_.epc,
                  entry_.eseq);
    log(cycle_, text);
  }
}

// Every packet of the interrupted context has committed, and the entry's EPC,
// ESTATUS and ESEQ replace any that the last of them wrote
void Model::irq_finish_entry() {
  for (Arch *state : {&vis_, &com_}) {
    state->epc = entry_.epc;
    state->estatus = entry_.estatus;
    state->eseq = entry_.eseq;
    state->cause = 0x80000000u | uint32_t(entry_.line);
    state->status = (state->status & ~1u) | 4u;
  }
  handler_floor_ = entry_.cycle;
  pc_ = (com_.ivec + 4 * uint32_t(entry_.line)) & PC_MASK;
  next_issue_ = entry_.cycle + 5;
  entry_.active = false;
  debug_entry_taken();
}

// =============================================================================
// IRQ window
// =============================================================================

// A csrr in the commit cycle of a csrw to the same register returns the
// register with that write applied and no other change of the cycle
uint32_t Model::read_irq_csr(uint32_t number) {
  uint32_t value = read_irq_register(number);
  if (tiu_commit_cycle_ != cycle_) return value;
  for (const auto &commit : tiu_commits_) {
    if (commit.first != number) continue;
    uint32_t written = commit.second;
    if (number >= CSR_TRIG_ENTRY && number < CSR_TRIG_ENTRY + 4 * TRIGGERS) {
      if (trigger_[(number - CSR_TRIG_ENTRY) / 4].armed) continue;
      value = (number - CSR_TRIG_ENTRY) % 4 == 2 ? written & 0x3FFFF : written;
      if ((number - CSR_TRIG_ENTRY) % 4 == 3) value = 0;
      continue;
    }
    switch (number) {
      case CSR_IRQ_PENDING: value &= ~written; break;
      case CSR_IRQ_ENABLE: value = written; break;
      case CSR_IRQ_OUT_EN: value = written & 0xE0000000u; break;
      case CSR_TRIG_LATE: value &= ~written; break;
      default: break;
    }
  }
  return value;
}

uint32_t Model::read_irq_register(uint32_t number) {
  uint32_t ready = irq_pending_ & irq_enable_;
  if (number >= CSR_TRIG_ENTRY && number < CSR_TRIG_ENTRY + 4 * TRIGGERS) {
    const TriggerEntry &entry = trigger_[(number - CSR_TRIG_ENTRY) / 4];
    switch ((number - CSR_TRIG_ENTRY) % 4) {
      case 0: return uint32_t(entry.time);
      case 1: return uint32_t(entry.time >> 32);
      case 2: return entry.descriptor;
      default: return 0;
    }
  }
  if (number >= CSR_TRIG_LATE_TIME && number < CSR_TRIG_LATE_TIME + 2 * TRIGGERS) {
    const TriggerEntry &entry = trigger_[(number - CSR_TRIG_LATE_TIME) / 2];
    return (number - CSR_TRIG_LATE_TIME) % 2 ? uint32_t(entry.late_time >> 32)
                                             : uint32_t(entry.late_time);
  }
  switch (number) {
    case CSR_IRQ_PENDING: return irq_pending_;
    case CSR_IRQ_ENABLE: return irq_enable_;
    case CSR_IRQ_NEXT: {
      if (!ready) return 0;
      return uint32_t(lowest_set(ready)) | (1u << 31);
    }
    case CSR_IRQ_OUT_EN: return irq_out_enable_;
    case CSR_IRQ_LINES: return irq_level_previous_;
    case CSR_TRIG_ARMED: {
      uint32_t armed = 0;
      for (int index = 0; index < TRIGGERS; ++index)
        if (trigger_[index].armed && trigger_[index].arm_cycle < cycle_) armed |= 1u << index;
      return armed;
    }
    case CSR_TRIG_LATE: return trigger_late_;
    default: return 0;
  }
}

// Window writes take effect at the end of the commit cycle
void Model::write_irq_csr(uint32_t number, uint32_t value) {
  Write write;
  write.vis = issue_ + 4;
  write.commit = issue_ + 4;
  write.keys = {K_CSR + int(number)};
  write.apply = [this, number, value](Arch &state) {
    if (&state != &com_) return;
    int64_t commit = cycle_;
    tiu_writes_.push_back([this, number, value, commit]() { tiu_write(number, value, commit); });
    if (tiu_commit_cycle_ != commit) tiu_commits_.clear();
    tiu_commit_cycle_ = commit;
    tiu_commits_.push_back({number, value});
  };
  char text[32];
  std::snprintf(text, sizeof text, "C %03x %08x", number, value);
  write.event = text;
  emit(std::move(write));
}

// A write of the IRQ window, from a csrw at the end of its commit cycle or
// from the APB set-up before the run
void Model::tiu_write(uint32_t number, uint32_t value, int64_t commit) {
  if (number >= CSR_TRIG_ENTRY && number < CSR_TRIG_ENTRY + 4 * TRIGGERS) {
    TriggerEntry &entry = trigger_[(number - CSR_TRIG_ENTRY) / 4];
    if (entry.armed) return;
    switch ((number - CSR_TRIG_ENTRY) % 4) {
      case 0: entry.time = (entry.time & ~0xFFFFFFFFull) | value; break;
      case 1: entry.time = (entry.time & 0xFFFFFFFFull) | (uint64_t(value) << 32); break;
      case 2: entry.descriptor = value & 0x3FFFF; break;
      default: break;
    }
    return;
  }
  switch (number) {
    case CSR_IRQ_PENDING: irq_pending_ &= ~value; break;
    case CSR_IRQ_ENABLE: irq_enable_ = value; break;
    case CSR_IRQ_SET: irq_pending_ |= value; break;
    case CSR_IRQ_OUT_EN: irq_out_enable_ = value & 0xE0000000u; break;
    case CSR_TRIG_ARM:
      for (int index = 0; index < TRIGGERS; ++index)
        if (((value >> index) & 1u) && !trigger_[index].armed)
          trigger_arm(index, trigger_[index].time, trigger_[index].descriptor, commit);
      break;
    case CSR_TRIG_DISARM:
      for (int index = 0; index < TRIGGERS; ++index)
        if ((value >> index) & 1u) trigger_[index].armed = false;
      break;
    case CSR_TRIG_LATE: trigger_late_ &= ~value; break;
    default: break;
  }
}

// Edges and late events of the cycle win over a clear in the same cycle
void Model::tiu_end_cycle() {
  for (auto &change : tiu_writes_) change();
  tiu_writes_.clear();
  for (const auto &late : late_events_) {
    trigger_[late.first].late_time = late.second;
    trigger_late_ |= 1u << late.first;
    irq_pending_ |= 1u << 31;
  }
  late_events_.clear();
  irq_pending_ |= irq_rising_ | dma_event_lines();
  irq_level_previous_ = irq_level_;
  irq_out_update(cycle_ + 1);
}

// o_irq is logged only in a test whose DMA is timed by the engine
void Model::irq_out_update(int64_t cycle) {
  // An entry clears its pending bit for o_irq at the end of the acknowledge
  // cycle, two cycles after the line is sampled
  uint32_t pending = irq_pending_;
  if (entry_.active && cycle <= entry_.cycle + 2) pending |= 1u << entry_.line;
  bool level = (pending & irq_out_enable_) != 0;
  if (!dma_.timing || level == irq_out_level_) return;
  irq_out_level_ = level;
  log(cycle, level ? "O 1" : "O 0");
}

// =============================================================================
// Trigger queue
// =============================================================================

void Model::trigger_arm(int index, uint64_t time, uint32_t descriptor, int64_t cycle) {
  TriggerEntry &entry = trigger_[index];
  entry.armed = true;
  entry.decided = false;
  entry.prefetch = true;
  entry.arm_cycle = cycle;
  entry.time = time;
  entry.descriptor = descriptor & 0x3FFFF;
}

// Both forms arm at the end of the commit cycle
void Model::exec_trigger(uint32_t word, uint64_t literal) {
  uint32_t op = word >> 26;
  Write write;
  write.vis = issue_ + 4;
  write.commit = issue_ + 4;
  if (op == 0x0E) {
    if (!slot_predicate(word)) return;
    int index = int(word & 7);
    write.apply = [this, index](Arch &state) {
      if (&state == &com_) tiu_writes_.push_back([this, index]() { trigger_[index].armed = false; });
    };
    emit(std::move(write));
    return;
  }

  int index = int((word >> 23) & 7);
  uint64_t time = literal;
  if (op == 0x0D) {
    int pair = int((word >> 18) & 31);
    time = uint64_t(read_sreg(2 * pair)) | (uint64_t(read_sreg(2 * pair + 1)) << 32);
  }
  uint32_t descriptor = word & 0x3FFFF;
  write.apply = [this, index, time, descriptor](Arch &state) {
    if (&state != &com_) return;
    int64_t commit = cycle_;
    tiu_writes_.push_back([this, index, time, descriptor, commit]() {
      trigger_arm(index, time, descriptor, commit);
    });
  };
  emit(std::move(write));
}

// Prefetch requests of newly armed entries, one a cycle in index order, after
// those of dispatch and the sequencer
void Model::trigger_prefetch_step() {
  for (int index = 0; index < TRIGGERS; ++index) {
    TriggerEntry &entry = trigger_[index];
    if (!entry.armed || !entry.prefetch || entry.arm_cycle >= cycle_) continue;
    entry.prefetch = false;
    Kernel kernel = kernel_of(entry.descriptor);
    if (!resident(kernel) && !queued(kernel)) request_prefetch(kernel, true);
    break;
  }
}

// TRIG_LATE, the late time and pending line 31 change at the end of the
// cycle, so a csrr in the cycle of the event still reads the old values
void Model::trigger_late(int index) {
  TriggerEntry &entry = trigger_[index];
  entry.armed = false;
  late_events_.push_back({index, entry.time});
  ++counters_.now[CNT_LATE_TRIG];
}

// A claimed start that an interrupt, halt, trap or rti overtakes is cancelled
// in D + 2 and is late at the end of that cycle. The sequencer stops as soon
// as the cause is seen, and only the late event waits for D + 2.
void Model::trigger_cancel() {
  if (trigger_claim_ < 0) return;
  if (!trigger_cancelled_) {
    if (cycle_ > trigger_first_) {
      trigger_claim_ = -1;
      return;
    }
    // An interrupt request behind an older trap blocks issue as its own
    // window would
    bool cancel = entry_.active || irq_block_ || halt_issued_ || stop_issue_ || debug_blocks();
    if (trap_.active) {
      cancel |= trap_.cycle + 3 <= trigger_first_ - 1;
      cancel |= trap_.decode && cycle_ == trigger_first_;
    }
    if (!cancel) return;
    seq_.busy = false;
    trigger_cancelled_ = true;
    trigger_cancelled_claim_ = trigger_first_ - 2;
  }
  if (cycle_ < trigger_first_) return;
  trigger_cancelled_ = false;
  trigger_late(trigger_claim_);
  trigger_claim_ = -1;
}

// An entry armed at the end of C first decides in C + 3, against the port
// time of D - 3 and D - 2
void Model::trigger_step() {
  for (int age = 3; age > 0; --age) time_history_[age] = time_history_[age - 1];
  time_history_[0] = time_base_ + uint64_t(time_step_ * (cycle_ - time_start_));
  uint64_t current = time_history_[2];
  uint64_t previous = time_history_[3];

  trigger_cancel();

  uint32_t due = 0;
  for (int index = 0; index < TRIGGERS; ++index) {
    TriggerEntry &entry = trigger_[index];
    if (!entry.armed || cycle_ < entry.arm_cycle + 3) continue;
    bool first = !entry.decided;
    entry.decided = true;
    if (first && previous >= entry.time) {
      trigger_late(index);
      continue;
    }
    if (previous < entry.time && current >= entry.time) due |= 1u << index;
  }
  if (!due) return;

  int first = lowest_set(due);
  bool in_flight = false;
  for (int64_t cycle : vector_issues_) in_flight |= cycle_ < cycle + 6;
  Kernel kernel = kernel_of(trigger_[first].descriptor);
  bool trap_now = trap_.active && (trap_.decode || trap_.cycle + 3 == cycle_);

  // HANDLER is the register as it stands at the start of the cycle. An rti
  // writes its restore at the end of its commit cycle r + 4, so an entry due
  // in r + 4 is still refused, although acceptance sees the restore then.
  bool start_ok = loose_ && !seq_.busy && !seq_.suspended && !in_flight &&
                  !(status_at_start_ & 4u) && resident(kernel) && !entry_.active &&
                  !irq_block_ && !halt_issued_ && !stop_issue_ && !debug_blocks() && !trap_now;
  for (int index = 0; index < TRIGGERS; ++index) {
    if (!((due >> index) & 1u)) continue;
    if (index == first && start_ok) {
      trace_claim(cycle_, true, kernel);
      start_kernel(kernel, cycle_ + 2);
      trigger_[index].armed = false;
      trigger_claim_ = index;
      trigger_first_ = cycle_ + 2;
      trigger_cancelled_ = false;
    } else {
      trigger_late(index);
    }
  }
}

}  // namespace mvd

// -----------------------------------------------------------------------------
// irq.cpp : interrupt entry, TIU registers and the trigger queue
// -----------------------------------------------------------------------------

#include <cstdio>

#include "keys.h"
#include "model.h"
#include "units.h"

namespace mvd {

namespace {

// IRQ window registers, CSR numbers
constexpr uint32_t CSR_IRQ_PENDING = 0x200;
constexpr uint32_t CSR_IRQ_ENABLE = 0x201;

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

// The streams stop in the cycle after the line is sampled, and the entry
// state is written once every older CSR write has committed
void Model::irq_decide() {
  if (entry_.active || trap_.active || halt_issued_ || stop_issue_) return;
  if (!(com_.status & 1u)) return;
  uint32_t ready = irq_pending_ & irq_enable_;
  if (!ready) return;
  int line = 0;
  while (!((ready >> line) & 1u)) ++line;
  if (trigger_claim_ >= 0 && cycle_ < trigger_first_) {
    entry_.active = true;
    trigger_cancel();
    entry_.active = false;
  }

  entry_ = {};
  entry_.active = true;
  entry_.cycle = cycle_;
  entry_.line = line;
  entry_.epc = pc_ & PC_MASK;
  entry_.estatus = status_value();
  bool running = seq_.busy && !seq_.suspended;
  if (running) {
    uint32_t count = seq_.kernel.count & 0x7F;
    entry_.eseq = (seq_.pc & PC_MASK) | (1u << 11) |
                  (((seq_.kernel.start & PC_MASK) << 7 | count) << 12);
    seq_.suspended = true;
  }
  irq_pending_ &= ~(1u << line);
  if (loose_) mode_changes_.push_back({cycle_, false});
  loose_ = false;

  char text[32];
  std::snprintf(text, sizeof text, "T %02x %03x %08x", 0x20 + line, entry_.epc, entry_.eseq);
  log(cycle_ + 2, text);
}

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
}

// =============================================================================
// IRQ window
// =============================================================================

uint32_t Model::read_irq_csr(uint32_t number) {
  switch (number) {
    case CSR_IRQ_PENDING: return irq_pending_;
    case CSR_IRQ_ENABLE: return irq_enable_;
    default: return 0;
  }
}

void Model::write_irq_csr(uint32_t number, uint32_t value) {
  Write write;
  write.vis = issue_ + 4;
  write.commit = issue_ + 4;
  write.keys = {K_CSR + int(number)};
  write.apply = [this, number, value](Arch &state) {
    if (&state != &com_) return;
    if (number == CSR_IRQ_PENDING) irq_pending_ &= ~value;
    if (number == CSR_IRQ_ENABLE) irq_enable_ = value;
  };
  char text[32];
  std::snprintf(text, sizeof text, "C %03x %08x", number, value);
  write.event = text;
  emit(std::move(write));
}

// =============================================================================
// Trigger queue
// =============================================================================

void Model::exec_trigger(uint32_t word) {
  uint32_t op = word >> 26;
  Write write;
  write.vis = issue_ + 4;
  write.commit = issue_ + 4;
  if (op == 0x0E) {
    if (!slot_predicate(word)) return;
    int index = int(word & 7);
    write.apply = [this, index](Arch &state) {
      if (&state == &com_) trigger_[index].armed = false;
    };
    emit(std::move(write));
    return;
  }

  int index = int((word >> 23) & 7);
  int pair = int((word >> 18) & 31);
  uint64_t time = uint64_t(read_sreg(2 * pair)) | (uint64_t(read_sreg(2 * pair + 1)) << 32);
  Kernel kernel = kernel_of(word);
  int64_t commit = issue_ + 4;
  write.apply = [this, index, time, kernel, commit](Arch &state) {
    if (&state != &com_) return;
    TriggerEntry &entry = trigger_[index];
    entry.armed = true;
    entry.compared = false;
    entry.arm_cycle = commit;
    entry.time = time;
    entry.kernel = kernel;
    bool queued = false;
    for (const PrefetchJob &job : prefetch_) queued |= job.kernel == kernel;
    if (!resident(kernel) && !queued) request_prefetch(kernel);
  };
  emit(std::move(write));
}

void Model::trigger_late(int index) {
  late_events_.push_back({index, trigger_[index].time});
  trigger_[index].armed = false;
  irq_rising_ |= 1u << 31;
}

// A claimed start that an interrupt, halt or trap overtakes is late
void Model::trigger_cancel() {
  if (trigger_claim_ < 0) return;
  if (cycle_ >= trigger_first_) {
    trigger_claim_ = -1;
    return;
  }
  if (!(entry_.active || halt_issued_ || stop_issue_ || trap_.active)) return;
  seq_.busy = false;
  late_events_.push_back({trigger_claim_, trigger_[trigger_claim_].time});
  irq_rising_ |= 1u << 31;
  trigger_claim_ = -1;
}

// The compare sees the registered time, so the entry falls due one cycle
// after the port value reaches its time and is decided in the next
void Model::trigger_step() {
  time_older_ = time_previous_;
  time_previous_ = time_now_;
  time_now_ = time_base_ + uint64_t(time_step_ * (cycle_ - time_start_));

  trigger_cancel();

  if (due_mask_) {
    int first = 0;
    while (!((due_mask_ >> first) & 1u)) ++first;
    bool in_flight = false;
    for (int64_t cycle : vector_issues_) in_flight |= cycle_ < cycle + 6;
    const TriggerEntry &entry = trigger_[first];
    bool start_ok = loose_ && !seq_.busy && !seq_.suspended && !in_flight &&
                    !(vis_.status & 4u) && resident(entry.kernel) && !entry_.active &&
                    !halt_issued_ && !stop_issue_ && !trap_.active;
    for (int index = 0; index < TRIGGERS; ++index) {
      if (!((due_mask_ >> index) & 1u)) continue;
      if (index == first && start_ok) {
        start_kernel(entry.kernel, cycle_ + 2);
        trigger_[index].armed = false;
        trigger_claim_ = index;
        trigger_first_ = cycle_ + 2;
      } else {
        trigger_late(index);
      }
    }
    due_mask_ = 0;
  }

  for (int index = 0; index < TRIGGERS; ++index) {
    TriggerEntry &entry = trigger_[index];
    if (!entry.armed || entry.arm_cycle >= cycle_) continue;
    bool first = !entry.compared;
    entry.compared = true;
    if (first && time_older_ >= entry.time) {
      trigger_late(index);
      continue;
    }
    if (time_older_ < entry.time && time_previous_ >= entry.time) due_mask_ |= 1u << index;
  }
}

}  // namespace mvd

// -----------------------------------------------------------------------------
// coupling.cpp : sequencer, I-Buff, prefetch and broadcast queue
// -----------------------------------------------------------------------------

#include <algorithm>
#include <cstdio>

#include "keys.h"
#include "model.h"
#include "units.h"

namespace mvd {

namespace {

uint32_t bits(uint32_t word, int high, int low) {
  return (word >> low) & ((1u << (high - low + 1)) - 1);
}

bool queue_form(uint32_t word) {
  uint32_t op = word >> 26;
  return op == 0x03 || op == 0x06 || op == 0x0C || op == 0x0F || op == 0x21 || op == 0x24;
}

// Next packet after pc in issue order, and the loop state after its END is
// evaluated, inner loop first
uint32_t loop_successor(Loop loops[2], uint32_t pc) {
  uint32_t next = (pc + 1) & PC_MASK;
  for (int lid = 1; lid >= 0; --lid) {
    Loop &loop = loops[lid];
    if (!loop.active || loop.end != pc) continue;
    if (loop_end_step(loop)) return loop.start;
  }
  return next;
}

}  // namespace

// =============================================================================
// Kernels and residency
// =============================================================================

Kernel Model::kernel_of(uint32_t word) const {
  Kernel kernel;
  kernel.start = bits(word, 17, 7);
  kernel.count = bits(word, 6, 0);
  if (kernel.count == 0) kernel.count = IBUF_PACKETS;
  return kernel;
}

bool Model::resident(const Kernel &kernel) const {
  return std::find(resident_.begin(), resident_.end(), kernel) != resident_.end();
}

bool Model::overlaps(const Kernel &first, const Kernel &second) const {
  if (first.count >= IBUF_PACKETS || second.count >= IBUF_PACKETS) return true;
  uint32_t base = second.start % IBUF_PACKETS;
  for (uint32_t offset = 0; offset < first.count; ++offset) {
    uint32_t index = (first.start + offset) % IBUF_PACKETS;
    if ((index + IBUF_PACKETS - base) % IBUF_PACKETS < second.count) return true;
  }
  return false;
}

bool Model::overwrites_live_kernel(const Kernel &kernel) const {
  return (seq_.busy || seq_.suspended) && overlaps(kernel, seq_.kernel);
}

// The model marks the kernel suspended in the first cycle of an interrupt
// request, while the kernel runs or waits for its copy up to the entry at the
// end of that cycle + 2
bool Model::kernel_entering() const {
  return entry_.active && entry_.suspended_kernel && cycle_ <= entry_.cycle + 2;
}

bool Model::queued(const Kernel &kernel) const {
  for (const PrefetchJob &job : prefetch_)
    if (job.kernel == kernel) return true;
  for (const PrefetchJob &job : writing_)
    if (job.kernel == kernel) return true;
  return false;
}

// A request is accepted when fewer than four were queued at the start of the
// cycle, and every resident kernel that it overlaps leaves the table
bool Model::request_prefetch(const Kernel &kernel, bool trigger) {
  if (prefetch_start_count_ >= PREFETCH_QUEUE) return false;
  std::deque<Kernel> kept;
  for (const Kernel &entry : resident_)
    if (!overlaps(entry, kernel)) kept.push_back(entry);
  resident_.swap(kept);
  PrefetchJob job;
  job.kernel = kernel;
  job.accept = cycle_;
  job.trigger = trigger;
  prefetch_.push_back(job);
  return true;
}

// Fetch reads the IMEM block of F1's address in every cycle of straight-line
// issue and of a redirect, and in the first cycle of a hold. From then until
// the cycle after DI issues again it reads nothing.
void Model::fetch_step() {
  FetchState state;
  if (cycle_ == 0 || stop_issue_ || (halt_issued_ && !su_issued_)) {
    state = FETCH_HALTED;
  } else if (entry_.active) {
    state = cycle_ >= entry_.cycle + 3 ? FETCH_BUBBLE : FETCH_HOLD;
  } else if (su_issued_) {
    state = FETCH_ISSUE;
  } else if (cycle_ < next_issue_) {
    state = FETCH_BUBBLE;
  } else {
    state = FETCH_HOLD;
  }
  bool reads = state != FETCH_HALTED &&
               !((state == FETCH_HOLD || state == FETCH_ISSUE) && fetch_previous_ == FETCH_HOLD);
  fetch_block_ = reads ? int((pc_ & PC_MASK) >> 8) : -1;
  fetch_previous_ = state;
  fetch_state_ = state;
}

// One packet a cycle in a cycle that fetch leaves its block free. A packet
// read in g is written in g + 2, and the kernel is resident from g + 3 of its
// last packet.
void Model::prefetch_step() {
  std::vector<PrefetchJob> still;
  for (PrefetchJob &job : writing_) {
    if (job.enter > cycle_) {
      still.push_back(job);
      continue;
    }

    // A later request whose packets are all read still counts as queued
    // until its own last packet lands, so it refuses the kernel too
    bool refused = false;
    for (const PrefetchJob &other : prefetch_)
      refused |= overlaps(other.kernel, job.kernel);
    for (const PrefetchJob &other : writing_)
      refused |= other.enter > cycle_ && overlaps(other.kernel, job.kernel);
    if (refused) continue;
    auto same = std::find(resident_.begin(), resident_.end(), job.kernel);
    if (same != resident_.end()) resident_.erase(same);
    resident_.push_back(job.kernel);
    while (resident_.size() > RESIDENT_KERNELS) resident_.pop_front();
  }
  writing_.swap(still);

  // A trigger prefetch at the head that overlaps a kernel waiting for a copy
  // of its own is dropped, because that copy would queue behind it. It still
  // counted as queued for the landings above. A request reaches the head in
  // the cycle after its acceptance at the earliest, and a resumed kernel
  // counts as suspended up to the issue cycle of its rti.
  bool head_waits = false;
  if (!prefetch_.empty()) {
    const PrefetchJob &head = prefetch_.front();
    bool suspended = (seq_.suspended && !kernel_entering()) ||
                     (seq_.busy && seq_.refetch && cycle_ == seq_.claim);
    bool running = seq_.busy && !suspended;
    bool live = (running || suspended) && overlaps(head.kernel, seq_.kernel);
    bool resume_waits = running && seq_.refetch && cycle_ > seq_.claim && !resident(seq_.kernel);
    bool drop = live && (suspended || resume_waits);
    drop |= startl_waits_copy_ && overlaps(head.kernel, startl_kernel_);
    if (head.trigger && head.copied == 0 && drop && cycle_ > head.accept) {
      prefetch_.pop_front();
      prefetch_free_ = cycle_ + 1;
    } else {
      head_waits = head.trigger && live;
    }
  }

  if (!prefetch_.empty() && !head_waits) {
    PrefetchJob &job = prefetch_.front();
    uint32_t address = (job.kernel.start + job.copied) & PC_MASK;
    if (cycle_ > job.accept && cycle_ >= prefetch_free_ && int(address >> 8) != fetch_block_) {
      ibuf_tag_[address % IBUF_PACKETS] = address;
      ++job.copied;
      if (job.copied == job.kernel.count) {
        job.enter = cycle_ + 2;
        writing_.push_back(job);
        prefetch_.pop_front();
        prefetch_free_ = cycle_ + 1;
      }
    }
  }
  prefetch_start_count_ = prefetch_.size();
}

// =============================================================================
// Broadcast queue
// =============================================================================

// The head leaves the speculative copy at issue and the committed copy at
// commit, so a trap that cancels the popping packet restores it
uint32_t Model::pop_bcq() {
  int taken = 0;
  for (const Write &write : packet_writes_) taken += write.ready == -1;
  if (size_t(taken) >= vis_.bcq.size()) {
    error("pop of an empty broadcast queue");
    return 0;
  }
  uint32_t value = vis_.bcq[taken];
  Write write;
  write.vis = issue_;
  write.commit = issue_ + 4;
  write.ready = -1;
  write.apply = [](Arch &state) {
    if (!state.bcq.empty()) state.bcq.pop_front();
  };
  emit(std::move(write));
  return value;
}

void Model::push_bcq(uint32_t value, int latency) {
  Write write;
  write.vis = issue_ + latency;
  write.commit = issue_ + latency;
  write.ready = -2;
  write.apply = [value](Arch &state) { state.bcq.push_back(value); };
  emit(std::move(write));
}

// Words present plus the pushes issued and not yet committed
size_t Model::bcq_fill() const {
  size_t in_flight = 0;
  for (const Write &write : pending_)
    if (write.ready == -2 && write.commit > cycle_) ++in_flight;
  return vis_.bcq.size() + in_flight;
}

int Model::packet_pops(const uint32_t *slots) {
  int pops = 0;
  if (queue_form(slots[4]) && slots[4]) ++pops;
  if (queue_form(slots[5]) && slots[5]) ++pops;
  uint32_t ctl = slots[3];
  bool queue_read = (ctl >> 26) == 0x05 && bits(ctl, 11, 0) == 0x00D;
  if (((ctl >> 26) == 0x0F || queue_read) && slot_predicate(ctl)) ++pops;
  return pops;
}

// =============================================================================
// Decode causes of coupling
// =============================================================================

uint32_t Model::coupling_cause(const uint32_t *slots) {
  uint32_t cause = TRAP_NONE;
  auto keep = [&cause](uint32_t candidate) {
    if (candidate && (!cause || candidate < cause)) cause = candidate;
  };

  bool vector = slots[4] || slots[5] || slots[6] || slots[7];
  uint32_t head = slots[3] >> 26;
  bool queue_ctl = head == 0x0F || (head == 0x05 && bits(slots[3], 11, 0) == 0x00D);
  if ((vector || (queue_ctl && slot_predicate(slots[3]))) && loose_) keep(TRAP_LOOSE_VECTOR);
  if (!loose_ && size_t(packet_pops(slots)) > vis_.bcq.size()) keep(TRAP_BCQ_EMPTY);

  uint32_t ctl = slots[3];
  uint32_t op = ctl >> 26;
  if ((op == 0x0A || op == 0x0B || op == 0x0C) && slot_predicate(ctl)) {
    if (op != 0x0C && seq_.suspended) keep(TRAP_HANDLER_COUPLING);
    if (op == 0x0C && overwrites_live_kernel(kernel_of(ctl))) keep(TRAP_KERNEL_OVERWRITE);
    if (op == 0x0A && !resident(kernel_of(ctl)) && overwrites_live_kernel(kernel_of(ctl)))
      keep(TRAP_KERNEL_OVERWRITE);
  }
  return cause;
}

uint32_t Model::kernel_cause(const uint32_t *slots) {
  uint32_t cause = decode_cause(slots);
  bool illegal = slots[0] || slots[1] || slots[2];
  uint32_t ctl_op = slots[3] >> 26;
  if (slots[3] && ctl_op != 0x04 && ctl_op != 0x0F) illegal = true;
  if (slots[3] && bits(slots[3], 25, 22) != 0) illegal = true;
  if (ctl_op == 0x04 && !bits(slots[3], 20, 20)) illegal = true;
  for (int slot = 4; slot <= 5; ++slot) {
    uint32_t op = slots[slot] >> 26;
    if (op == 0x13 || op == 0x14) illegal = true;
  }
  if (illegal) cause = TRAP_ILLEGAL;
  return cause;
}

// =============================================================================
// Holds of the scalar unit
// =============================================================================

// Reason 1 is wait, 2 is start_l and 3 a push with the queue full
bool Model::su_hold(const uint32_t *slots, int &reason) {
  reason = 0;
  uint32_t ctl = slots[3];
  uint32_t op = ctl >> 26;
  bool literal = op == 0x10;
  bool ctl_true = ctl && op != 0x0D && !literal && slot_predicate(ctl);
  bool sequencer_idle = !seq_busy_at_start_ || seq_.suspended;

  if (ctl_true && op == 0x09) {
    int64_t floor = seq_.suspended ? handler_floor_ : 0;
    bool in_flight = false;
    for (int64_t cycle : vector_issues_)
      if (cycle >= floor && cycle_ < cycle + 6) in_flight = true;
    if (!sequencer_idle || in_flight) {
      reason = 1;
      return true;
    }
  }

  if (ctl_true && op == 0x0A) {
    Kernel kernel = kernel_of(ctl);
    startl_waits_copy_ = !resident(kernel);
    startl_kernel_ = kernel;
    if (!resident(kernel) && !queued(kernel)) request_prefetch(kernel);
    if (seq_busy_at_start_ || seq_.busy || !resident(kernel)) {
      reason = 2;
      return true;
    }
  }

  int pushes = (!literal && (slots[1] >> 26) == 0x0F && slot_predicate(slots[1])) ? 1 : 0;
  pushes += (op == 0x06 && bits(ctl, 11, 0) == 0x00D && ctl_true) ? 1 : 0;
  if (pushes && bcq_fill() + size_t(pushes) > BCQ_WORDS) {
    reason = 3;
    return true;
  }
  return false;
}

// =============================================================================
// Sequencer
// =============================================================================

void Model::save_sequencer() {
  auto stale = [this](const std::pair<int64_t, Sequencer> &saved) {
    return saved.first + 4 <= cycle_;
  };
  sequencer_undo_.erase(std::remove_if(sequencer_undo_.begin(), sequencer_undo_.end(), stale),
                        sequencer_undo_.end());
  sequencer_undo_.push_back({cycle_, seq_});
}

void Model::start_kernel(const Kernel &kernel, int64_t first_issue) {
  seq_.busy = true;
  seq_.suspended = false;
  seq_.refetch = false;
  seq_.kernel = kernel;
  seq_.pc = kernel.start;
  seq_.next_issue = first_issue;
  seq_.claim = cycle_;
}

void Model::exec_kernel_ctl(uint32_t word) {
  if (word == 0 || !slot_predicate(word)) return;
  uint32_t op = bits(word, 31, 26);
  if (op == 0x0F) {
    write_va_addr(int(bits(word, 2, 0)), pop_bcq());
    return;
  }
  if (op != 0x04) return;

  int lid = int(bits(word, 21, 21));
  bool immediate = bits(word, 20, 20);
  check_loop_rules(lid, true, issue_pc_);
  Loop loop;
  loop.start = (issue_pc_ + bits(word, 19, 16)) & PC_MASK;
  loop.end = (issue_pc_ + bits(word, 15, 6)) & PC_MASK;
  loop.count = immediate ? bits(word, 5, 0) : (read_sreg(int(bits(word, 5, 0))) & 0xFFFF);
  loop.active = true;
  Write write;
  write.vis = issue_ + 3;
  write.commit = issue_ + 4;
  write.keys = {K_LOOP + 2 + lid};
  write.apply = [lid, loop](Arch &s) { s.seq_loop[lid] = loop; };
  emit(std::move(write));
}

// Residency is first judged in the cycle after rti, so a request accepted in
// the rti cycle that removes the kernel sends it to a copy. The request is
// presented again in every cycle in which the kernel is neither resident nor
// queued, also while trap control blocks issue, and the kernel issues 2 cycles
// after it becomes resident.
void Model::sequencer_refill() {
  if (!seq_.busy || (seq_.suspended && !kernel_entering()) || !seq_.refetch ||
      cycle_ <= seq_.claim)
    return;
  if (!resident(seq_.kernel)) {
    if (!queued(seq_.kernel)) request_prefetch(seq_.kernel);
    counters_.now[CNT_HOLD_REFILL] = 1;
    return;
  }
  seq_.refetch = false;
  seq_.next_issue = std::max(seq_.next_issue, cycle_ + 2);
}

void Model::sequencer_issue() {
  seq_held_on_pop_ = false;
  if (!seq_.busy || seq_.suspended || seq_.refetch) return;
  if (cycle_ < seq_.next_issue) return;

  uint32_t pc = seq_.pc & PC_MASK;
  if (ibuf_tag_[pc % IBUF_PACKETS] != int64_t(pc)) {
    fatal("kernel packet not in the I-Buff");
    return;
  }
  uint32_t slots[8];
  for (int slot = 0; slot < 8; ++slot) {
    uint32_t word = 0;
    for (int byte = 0; byte < 4; ++byte)
      word |= uint32_t(imem_[pc * 32 + 4 * slot + byte]) << (8 * byte);
    slots[slot] = word;
  }

  stream_ = 1;
  issue_ = cycle_;
  issue_pc_ = pc;

  // A packet that an rti of this cycle ends with its kernel is discarded
  // there and raises no decode trap
  uint32_t cause = kernel_cause(slots);
  if (cause && rti_ending_) {
    stream_ = 0;
    return;
  }
  if (cause) {
    raise_trap(true, cause, pc, 0);
    seq_decode_trap_ = true;
    stream_ = 0;
    return;
  }
  if (size_t(packet_pops(slots)) > vis_.bcq.size()) {
    while (!errors_.empty() && errors_.back().issue == issue_) errors_.pop_back();
    seq_held_on_pop_ = size_t(packet_pops(slots)) > bcq_fill();
    seq_pop_hold_ = true;
    stream_ = 0;
    return;
  }

  char text[16];
  std::snprintf(text, sizeof text, "I 1 %03x", pc);
  log(cycle_, text);
  counters_.now[CNT_ISSUE_SEQ] = 1;
  seq_issued_ = true;
  seq_issued_pc_ = pc;
  if (slots[4] || slots[5] || slots[6] || slots[7]) vector_issues_.push_back(cycle_);

  precise_cause_ = 0;
  precise_tval_ = 0;
  for (auto &lane : packet_sticky_) lane = 0;
  exec_kernel_ctl(slots[3]);
  exec_vector(4, slots[4], slots);
  exec_vector(5, slots[5], slots);
  exec_vbfp(slots[4]);
  exec_vbfp(slots[5]);
  exec_vl(6, slots[6]);
  exec_vl(7, slots[7]);
  queue_packet_writes();
  if (precise_cause_) raise_trap(false, precise_cause_, pc, precise_tval_);

  // Sequencer loops, inner loop first
  uint32_t next = (pc + 1) & PC_MASK;
  bool branched = false;
  for (int lid = 1; lid >= 0; --lid) {
    Loop &loop = vis_.seq_loop[lid];
    if (!loop.active || loop.end != pc) continue;
    check_loop_read(K_LOOP + 2 + lid);
    Loop updated = loop;
    if (loop_end_step(updated)) {
      next = loop.start;
      branched = true;
    }
    loop = updated;
    Write write;
    write.issue = issue_;
    write.vis = issue_;
    write.commit = issue_ + 4;
    write.ready = issue_;
    write.vis_applied = true;
    write.stream = 1;
    write.apply = [lid, updated](Arch &state) { state.seq_loop[lid] = updated; };
    pending_.push_back(std::move(write));
    if (updated.active) break;
  }

  uint32_t last = (seq_.kernel.start + seq_.kernel.count - 1) & PC_MASK;
  if (!branched && pc == last) {
    save_sequencer();
    seq_.busy = false;
  }
  seq_.pc = next;
  seq_.next_issue = cycle_ + 1;
  stream_ = 0;
}

// =============================================================================
// Coupling operations of the scalar unit
// =============================================================================

void Model::exec_coupling(uint32_t word) {
  uint32_t op = bits(word, 31, 26);
  switch (op) {
    case 0x09:
      if (loose_) mode_changes_.push_back({issue_, false});
      loose_ = false;
      break;
    case 0x0A:
      trace_claim(issue_, false, kernel_of(word));
      save_sequencer();
      start_kernel(kernel_of(word), issue_ + 2);
      if (!loose_) mode_changes_.push_back({issue_, true});
      loose_ = true;
      break;
    case 0x0B:
      if (!loose_) mode_changes_.push_back({issue_, true});
      loose_ = true;
      break;
    case 0x0C:
      if (!request_prefetch(kernel_of(word))) error("ibpf finds four prefetch requests queued");
      break;
    case 0x0F: write_va_addr(int(bits(word, 2, 0)), pop_bcq()); break;
    default: break;
  }
}

void Model::exec_rti() {
  check_read(K_CSR + 0x001);
  check_read(K_CSR + 0x002);
  check_read(K_CSR + 0x003);

  // A line taken before the rti commits would leave its handler with IE set
  if (accept_ie()) error("rti issued with STATUS.IE set");

  // A csrr of STATUS in the target packet already reads the restore, which is
  // no write in flight for it, and acceptance sees the restore at its commit
  uint32_t restored = vis_.estatus;
  uint32_t eseq = vis_.eseq;
  Write write;
  write.vis = issue_ + 1;
  write.commit = issue_ + 4;
  write.keys = {K_CSR + 0x000};
  write.apply = [restored](Arch &s) { s.status = restored & 0x5; };
  trace_rti_commit_ = write.commit;
  emit(std::move(write));
  branch_taken_ = true;
  branch_target_ = vis_.epc;

  bool loose = (restored >> 1) & 1;
  bool valid = (eseq >> 11) & 1;
  if (loose != loose_) mode_changes_.push_back({issue_, loose});
  loose_ = loose;

  // A running kernel survives only an rti into loose mode with the ESEQ valid
  // bit clear. Otherwise its packet of this cycle still issues or traps, and
  // the kernel ends after the sequencer's turn, ahead of the ESEQ resume.
  rti_ending_ = seq_.busy && !seq_.suspended && (!loose || valid);
  rti_resume_ = loose && valid;
  rti_eseq_ = eseq;
  if (loose || rti_ending_) save_sequencer();
  if (!loose) return;
  if (valid) {
    if (!rti_ending_) resume_from_eseq();
  } else if (seq_.suspended) {
    seq_.suspended = false;
    seq_.busy = false;
  }
}

void Model::resume_from_eseq() {
  Kernel kernel;
  kernel.start = bits(rti_eseq_, 29, 19);
  kernel.count = bits(rti_eseq_, 18, 12);
  if (kernel.count == 0) kernel.count = IBUF_PACKETS;
  start_kernel(kernel, issue_ + 3);
  seq_.pc = rti_eseq_ & PC_MASK;
  seq_.refetch = true;
}

void Model::rti_end_kernel() {
  if (!rti_ending_) return;
  rti_ending_ = false;

  // A trigger kernel claimed in this cycle or the one before has no packet
  // yet, so its start is cancelled in the cycle its first packet was due. The
  // rti has left the sequencer idle or running the ESEQ kernel, and the
  // cancel must not change it.
  if (trigger_claim_ >= 0 && cycle_ < trigger_first_) {
    trigger_cancelled_ = true;
    trigger_cancelled_claim_ = trigger_first_ - 2;
  }
  seq_.busy = false;
  if (rti_resume_) resume_from_eseq();
}

uint32_t Model::status_value() const {
  bool running = seq_.busy && !seq_.suspended;
  return (vis_.status & 0x5) | (loose_ ? 2u : 0u) | (running ? 8u : 0u) |
         (seq_.suspended ? 16u : 0u);
}

// =============================================================================
// Loop program rules
// =============================================================================

// Fetch evaluates an END two cycles ahead of issue, so a loop rewritten that
// late would still run its old END. The next two packets are taken both by
// address and in issue order, which differ when the loop packet is itself an
// END that branches back.
void Model::check_loop_rules(int lid, bool sequencer, uint32_t pc) {
  const Loop *current = sequencer ? vis_.seq_loop : vis_.loop;
  const Loop &loop = current[lid];
  bool by_address = loop.active &&
                    (loop.end == ((pc + 1) & PC_MASK) || loop.end == ((pc + 2) & PC_MASK));

  Loop ahead[2] = {current[0], current[1]};
  uint32_t first = loop_successor(ahead, pc);
  const Loop after = ahead[lid];
  uint32_t second = loop_successor(ahead, first);
  bool in_order = after.active && (after.end == first || after.end == second);

  if (by_address || in_order) {
    char text[96];
    std::snprintf(text, sizeof text, "loop rewrites active %s%d whose END is in the next two packets",
                  sequencer ? "SLP" : "LP", lid);
    error(text);
  }
}

void Model::check_lp_csr_fetch(uint32_t pc) {
  for (int lid = 0; lid < 2; ++lid) {
    if (issue_ - lp_csr_issue_[lid] >= 8) continue;
    if (pc != lp_csr_ends_[lid][0] && pc != lp_csr_ends_[lid][1]) continue;
    char text[96];
    std::snprintf(text, sizeof text,
                  "csrw of LP%d fewer than 6 cycles before the END it affects is fetched", lid);
    error(text);
    lp_csr_issue_[lid] = -100;
  }
}

}  // namespace mvd

// -----------------------------------------------------------------------------
// dma_engine.cpp : cycle timing of the DMA engine and its AXI memory
// -----------------------------------------------------------------------------

#include "dma_engine.h"

#include <algorithm>

#include "system.h"

namespace mvd {

namespace {

constexpr int BEAT = 32;
constexpr int MAX_BEATS = 16;
constexpr uint64_t PAGE = 4096;
constexpr int AR_QUEUE = 2;
constexpr int READER_QUEUE = 2;
constexpr int W_IN_FLIGHT = 4;
constexpr int LINES_IN_FLIGHT = 3;

constexpr uint32_t RESP_OKAY = 0;
constexpr uint32_t RESP_SLVERR = 2;
constexpr uint32_t RESP_DECERR = 3;

// Error sources in the order kept when they reach a channel in one cycle
constexpr int RANK_R = 0;
constexpr int RANK_B = 1;
constexpr int RANK_PARITY = 2;

uint64_t mask_of(uint32_t endpoint) {
  switch (endpoint) {
    case DMA_VMEM: return 0x3FFFF;
    case DMA_DMEM: return 0xFFFF;
    default: return 0xFFFFFFFFULL;
  }
}

int half_of(uint32_t endpoint, uint64_t address) {
  return endpoint == DMA_VMEM ? int((address >> 17) & 1) : int((address >> 15) & 1);
}

}  // namespace

// =============================================================================
// Testbench memory
// =============================================================================

void AxiMemory::reseed() {
  random_state = uint32_t(settings.seed) * 0x85EBCA6Bu + 0x2545F491u;
  if (random_state == 0) random_state = 0x2545F491u;
}

uint32_t AxiMemory::next() {
  random_state ^= random_state << 13;
  random_state ^= random_state >> 17;
  random_state ^= random_state << 5;
  return random_state;
}

int AxiMemory::delay() {
  if (settings.delay == 0) return 0;
  return int(next() % uint32_t(settings.delay + 1));
}

bool AxiMemory::ready() {
  if (settings.delay == 0) return true;
  return next() % uint32_t(settings.delay + 1) == 0;
}

uint32_t AxiMemory::response(uint64_t address, int beats) {
  uint64_t last = address + uint64_t(beats * BEAT) - 1;
  if (address >= EXT_SLVERR_BASE && last < EXT_SLVERR_END) return RESP_SLVERR;
  if (address >= EXT_BASE && last < EXT_END) return RESP_OKAY;
  return RESP_DECERR;
}

// The memory's clock edge at the end of a cycle, in the order of its process
void AxiMemory::end_cycle(int64_t cycle, bool ar, int ar_id, uint64_t ar_address, int ar_beats,
                          bool aw, int aw_id, uint64_t aw_address, int aw_beats, bool w) {
  if (aw) writes.push_back({aw_id, aw_beats, 0, response(aw_address, aw_beats), 0});
  if (ar) {
    Burst burst{ar_id, ar_beats, 0, response(ar_address, ar_beats), 0};
    burst.ready = cycle + 1 + settings.latency + delay();
    reads.push_back(burst);
  }
  if (w) ++write_beats;
  while (!writes.empty() && write_beats > 0) {
    --write_beats;
    Burst &burst = writes.front();
    ++burst.beat;
    if (burst.beat == burst.beats) {
      Response done{burst.id, burst.resp, 0};
      done.ready = cycle + 1 + settings.latency + delay();
      responses.push_back(done);
      writes.pop_front();
    }
  }

  // Write response, the oldest of its ID
  {
    int chosen = -1;
    for (size_t index = 0; index < responses.size(); ++index) {
      bool oldest = true;
      for (size_t older = 0; older < index; ++older)
        if (responses[older].id == responses[index].id) oldest = false;
      if (oldest && responses[index].ready <= cycle &&
          (chosen < 0 || (settings.reorder && next() % 2 == 0)))
        chosen = int(index);
      if (!settings.reorder) break;
    }
    if (chosen >= 0 && ready()) {
      bvalid = true;
      bid = responses[chosen].id;
      bresp = responses[chosen].resp;
      responses.erase(responses.begin() + chosen);
    } else {
      bvalid = false;
    }
  }

  // Read beat, from the oldest burst of its ID
  {
    int chosen = -1;
    for (size_t index = 0; index < reads.size(); ++index) {
      bool oldest = true;
      for (size_t older = 0; older < index; ++older)
        if (reads[older].id == reads[index].id) oldest = false;
      if (oldest && reads[index].ready <= cycle &&
          (chosen < 0 || (settings.reorder && next() % 2 == 0)))
        chosen = int(index);
      if (!settings.reorder) break;
    }
    if (chosen >= 0 && ready()) {
      Burst &burst = reads[chosen];
      rvalid = true;
      rid = burst.id;
      rresp = burst.resp;
      rlast = burst.beat == burst.beats - 1;
      ++burst.beat;
      if (burst.beat == burst.beats) reads.erase(reads.begin() + chosen);
    } else {
      rvalid = false;
    }
  }

  awready = ready();
  wready = ready();
  arready = ready();

  // ARREADY only in every ar_period-th cycle from cycle 0 of the run
  if (settings.ar_period > 0 && cycle + 1 >= 0 && (cycle + 1) % settings.ar_period != 0)
    arready = false;
}

// =============================================================================
// Channels
// =============================================================================

void DmaEngine::start(int number, int64_t cycle, const uint32_t *reg, bool valid) {
  EngineChannel &channel = channel_[number];
  channel = EngineChannel();
  channel.busy = true;
  channel.start = cycle;
  channel.valid = valid;
  if (!valid) return;

  // Bursts end at a row end, after 16 beats and at a 4 KiB page of an AXI side
  uint32_t source_endpoint = reg[DMA_CFG] & 3;
  uint32_t destination_endpoint = (reg[DMA_CFG] >> 2) & 3;
  uint64_t source_mask = mask_of(source_endpoint);
  uint64_t destination_mask = mask_of(destination_endpoint);
  for (uint32_t frame = 0; frame < reg[DMA_CCNT]; ++frame) {
    for (uint32_t row = 0; row < reg[DMA_BCNT]; ++row) {
      uint32_t source = reg[DMA_SRC] + frame * reg[DMA_SRC_CSTRIDE] + row * reg[DMA_SRC_BSTRIDE];
      uint32_t destination =
          reg[DMA_DST] + frame * reg[DMA_DST_CSTRIDE] + row * reg[DMA_DST_BSTRIDE];
      uint32_t offset = 0;
      while (offset < reg[DMA_ACNT]) {
        DmaBurst burst;
        burst.channel = number;
        burst.source_endpoint = source_endpoint;
        burst.destination_endpoint = destination_endpoint;
        burst.source = (source + offset) & source_mask;
        burst.destination = (destination + offset) & destination_mask;
        int beats = std::min<int>(MAX_BEATS, int((reg[DMA_ACNT] - offset) / BEAT));
        if (source_endpoint == DMA_AXI)
          beats = std::min<int>(beats, int((PAGE - burst.source % PAGE) / BEAT));
        if (destination_endpoint == DMA_AXI)
          beats = std::min<int>(beats, int((PAGE - burst.destination % PAGE) / BEAT));
        burst.beats = beats;
        burst.buffer = source_endpoint == DMA_AXI ? 0 : 1;
        burst.sink = destination_endpoint == DMA_AXI ? SINK_AXI : SINK_LOCAL;
        if (source_endpoint != DMA_AXI) burst.position = int((burst.source >> 5) & 1);
        else if (destination_endpoint != DMA_AXI)
          burst.position = int((burst.destination >> 5) & 1);
        channel.plan.push_back(burst);
        offset += uint32_t(beats * BEAT);
      }
    }
  }
}

// A STOP in the cycle of the START, in the check cycle of an invalid
// descriptor, or in the finish cycle has no effect
void DmaEngine::stop(int number, int64_t cycle) {
  EngineChannel &channel = channel_[number];
  if (!channel.busy || cycle <= channel.start) return;
  if (!channel.valid) return;
  if (channel.stop == DMA_NEVER) channel.stop = cycle;
}

bool DmaEngine::idle() const {
  for (const EngineChannel &channel : channel_)
    if (channel.busy) return false;
  return true;
}

void DmaEngine::reach(int number, int64_t cycle, uint32_t cause, int rank) {
  EngineChannel &channel = channel_[number];
  if (channel.error_reach == DMA_NEVER || cycle < channel.error_reach ||
      (cycle == channel.error_reach && rank < channel.rank)) {
    channel.error_reach = cycle;
    channel.cause = cause;
    channel.rank = rank;
  }
}

void DmaEngine::complete(int burst, int64_t cycle) {
  DmaBurst &done = bursts[burst];
  channel_[done.channel].counted.push_back(cycle + 1);
  if (!done.discarded) completed.push_back(burst);
}

void DmaEngine::release_slot(int buffer, int64_t cycle) { slot_returns_.push_back({cycle + 2, buffer}); }

bool DmaEngine::to_discard(const DmaBurst &burst, int64_t cycle) const {
  if (burst.marked_from != DMA_NEVER && burst.marked_from <= cycle) return true;
  const EngineChannel &channel = channel_[burst.channel];
  if (channel.error_reach != DMA_NEVER && channel.error_reach <= cycle) return true;
  return channel.stop != DMA_NEVER && channel.stop + 1 <= cycle;
}

// =============================================================================
// Cycle
// =============================================================================

void DmaEngine::step(int64_t t, const bool *vmem_free, const bool *dmem_free,
                     const std::vector<uint8_t> &ram_bad) {
  completed.clear();
  finished.clear();
  beats = 0;

  // Returns seen from this cycle, and the counts at its start
  auto settle = [t](std::vector<std::pair<int64_t, int>> &returns, auto apply) {
    std::vector<std::pair<int64_t, int>> later;
    for (auto &item : returns) {
      if (item.first <= t) apply(item.second);
      else later.push_back(item);
    }
    returns.swap(later);
  };
  settle(slot_returns_, [this](int buffer) { ++slots_[buffer]; });
  settle(credit_returns_, [this](int count) { credits_ += count; });
  size_t ar_queue_start = ar_queue_.size();
  size_t reader_queue_start = reader_queue_.size();
  int axi_in_flight_start = axi_in_flight_;
  size_t lines_start = lines_.size();
  bool axi_unread_start = axi_burst_ >= 0 && axi_read_ < bursts[axi_burst_].beats;
  bool local_unread_start = local_burst_ >= 0 && local_read_ < bursts[local_burst_].beats;
  bool aw_empty_start = aw_register_ < 0;
  bool w_empty_start = w_register_ < 0;
  bool ar_empty_start = ar_register_ < 0;
  bool reader_idle_start = reader_ < 0;

  // ---------------------------------------------------------------------------
  // Manager-port handshakes
  // ---------------------------------------------------------------------------

  bool ar_handshake = !ar_empty_start && ar_valid_from_ <= t && memory.arready;
  bool aw_handshake = !aw_empty_start && aw_valid_from_ <= t && memory.awready;
  bool w_handshake = !w_empty_start && w_valid_from_ <= t && memory.wready;
  int ar_burst = ar_register_;
  int aw_burst = aw_register_;

  if (memory.rvalid) {
    ++beats;
    auto found = std::find_if(reads_out_.begin(), reads_out_.end(),
                              [this](int index) { return bursts[index].channel == memory.rid; });
    if (found != reads_out_.end()) {
      DmaBurst &burst = bursts[*found];
      ++burst.r_beats;
      if (memory.rresp != RESP_OKAY) {
        reach(burst.channel, t + 2, memory.rresp - 1, RANK_R);
        if (burst.marked_from == DMA_NEVER) burst.marked_from = t + 2;
      }
      if (burst.r_beats == burst.beats) {
        burst.head_from = t + 2;
        queue_[0][burst.sink].push_back(*found);
        credit_returns_.push_back({t + 2, 1});
        reads_out_.erase(found);
      }
    }
  }
  if (memory.bvalid) {
    auto found = std::find_if(writes_out_.begin(), writes_out_.end(),
                              [this](int index) { return bursts[index].channel == memory.bid; });
    if (found != writes_out_.end()) {
      int index = *found;
      writes_out_.erase(found);
      credit_returns_.push_back({t + 2, 1});
      if (memory.bresp != RESP_OKAY)
        reach(bursts[index].channel, t + 2, memory.bresp - 1, RANK_B);
      complete(index, t + 1);
    }
  }
  if (w_handshake) ++beats;

  // ---------------------------------------------------------------------------
  // Buffer read ports
  // ---------------------------------------------------------------------------

  int axi_wants = -1;
  if (axi_burst_ >= 0 && axi_read_ < bursts[axi_burst_].beats && axi_read_from_ <= t &&
      axi_in_flight_start < W_IN_FLIGHT)
    axi_wants = bursts[axi_burst_].buffer;
  int local_wants = -1;
  if (local_burst_ >= 0 && local_read_ < bursts[local_burst_].beats && local_read_from_ <= t &&
      int(lines_start) < LINES_IN_FLIGHT)
    local_wants = bursts[local_burst_].buffer;

  bool axi_granted = false, local_granted = false;
  for (int buffer = 0; buffer < 2; ++buffer) {
    bool axi = axi_wants == buffer, local = local_wants == buffer;
    if (axi && local) {
      (port_turn_[buffer] == 0 ? axi_granted : local_granted) = true;
      port_turn_[buffer] ^= 1;
    } else if (axi) {
      axi_granted = true;
    } else if (local) {
      local_granted = true;
    }
  }

  bool axi_last_read = false;
  if (axi_granted) {
    DmaBurst &burst = bursts[axi_burst_];
    bool last = axi_read_ == burst.beats - 1;
    w_queue_.push_back({axi_burst_, t + 2});
    ++axi_read_;
    ++axi_in_flight_;
    if (last) {
      release_slot(burst.buffer, t);
      axi_last_read = true;
    }
  }
  bool local_last_read = false;
  if (local_granted) {
    DmaBurst &burst = bursts[local_burst_];
    uint64_t address = (burst.destination + uint64_t(local_read_ * BEAT)) &
                       mask_of(burst.destination_endpoint);
    int left = burst.beats - local_read_;
    int covers = burst.destination_endpoint == DMA_VMEM && !(address & 32) &&
                         (local_read_ + burst.position) % 2 == 0 && left >= 2
                     ? 2
                     : 1;
    bool last = covers == left;
    lines_.push_back({local_burst_, burst.destination_endpoint,
                      half_of(burst.destination_endpoint, address), t + 2, last});
    local_read_ += covers;
    if (last) {
      release_slot(burst.buffer, t);
      local_last_read = true;
    }
  }

  // ---------------------------------------------------------------------------
  // VMEM and DMEM ports
  // ---------------------------------------------------------------------------

  bool reader_wants = reader_ >= 0 && reader_present_ <= t &&
                      reader_beat_ < bursts[reader_].beats;
  uint32_t reader_endpoint = reader_wants ? bursts[reader_].source_endpoint : 0;
  uint64_t reader_address = 0;
  int reader_covers = 1;
  if (reader_wants) {
    const DmaBurst &burst = bursts[reader_];
    reader_address = (burst.source + uint64_t(reader_beat_ * BEAT)) & mask_of(reader_endpoint);
    if (reader_endpoint == DMA_VMEM && !(reader_address & 32) &&
        burst.beats - reader_beat_ >= 2)
      reader_covers = 2;
  }
  bool writer_wants = !lines_.empty() && lines_.front().ready <= t;
  const LineWrite *line = writer_wants ? &lines_.front() : nullptr;

  bool reader_granted = false, writer_granted = false;

  // VMEM: a request left waiting goes first, and otherwise the turn decides
  {
    bool reader = reader_wants && reader_endpoint == DMA_VMEM;
    bool writer = writer_wants && line->endpoint == DMA_VMEM;
    int chosen = -1;
    if (vmem_held_ == 0 && reader) chosen = 0;
    else if (vmem_held_ == 1 && writer) chosen = 1;
    else if (reader && writer) chosen = vmem_turn_;
    else if (reader) chosen = 0;
    else if (writer) chosen = 1;
    if (chosen >= 0) {
      int half = chosen == 0 ? half_of(DMA_VMEM, reader_address) : line->half;
      if (vmem_free[half]) {
        (chosen == 0 ? reader_granted : writer_granted) = true;
        vmem_turn_ = 1 - chosen;
        vmem_held_ = -1;
      } else {
        vmem_held_ = chosen;
      }
    } else {
      vmem_held_ = -1;
    }
  }

  // DMEM: a read port and a write port, taking turns on one half
  {
    bool reader = reader_wants && reader_endpoint == DMA_DMEM;
    bool writer = writer_wants && line->endpoint == DMA_DMEM;
    int reader_half = reader ? half_of(DMA_DMEM, reader_address) : -1;
    int writer_half = writer ? line->half : -1;
    if (reader && writer && reader_half == writer_half) {
      if (dmem_free[reader_half]) {
        (dmem_turn_ == 0 ? reader_granted : writer_granted) = true;
        dmem_turn_ ^= 1;
      }
    } else {
      if (reader && dmem_free[reader_half]) reader_granted = true;
      if (writer && dmem_free[writer_half]) writer_granted = true;
    }
  }

  bool reader_last = false;
  if (reader_granted) {
    DmaBurst &burst = bursts[reader_];
    for (int byte = 0; byte < reader_covers * BEAT && reader_endpoint == DMA_VMEM; ++byte) {
      if (ram_bad[(reader_address + uint64_t(byte)) & 0x3FFFF]) {
        reach(burst.channel, t + 5, DMA_CAUSE_PARITY, RANK_PARITY);
        if (burst.marked_from == DMA_NEVER) burst.marked_from = t + 5;
        break;
      }
    }
    reader_beat_ += reader_covers;
    reader_present_ = t + 1;
    if (reader_beat_ >= burst.beats) {
      burst.head_from = t + 5;
      queue_[1][burst.sink].push_back(reader_);
      reader_last = true;
    }
  }
  if (writer_granted) {
    LineWrite done = lines_.front();
    lines_.pop_front();
    if (done.last) complete(done.burst, t);
  }

  // ---------------------------------------------------------------------------
  // Registers of the AXI channels
  // ---------------------------------------------------------------------------

  if (w_handshake) {
    w_register_ = -1;
    --axi_in_flight_;
  }
  if (w_register_ < 0 && !w_queue_.empty() && w_queue_.front().ready <= t) {
    w_register_ = w_queue_.front().burst;
    w_valid_from_ = t + 1;
    w_queue_.pop_front();
  }
  if (ar_handshake) {
    reads_out_.push_back(ar_register_);
    ar_register_ = -1;
  }
  if (ar_register_ < 0 && !ar_queue_.empty() && ar_queue_.front().second < t) {
    ar_register_ = ar_queue_.front().first;
    ar_valid_from_ = t + 1;
    ar_queue_.pop_front();
  }
  if (aw_handshake) {
    writes_out_.push_back(aw_register_);
    aw_register_ = -1;
  }

  // ---------------------------------------------------------------------------
  // Sinks take their heads
  // ---------------------------------------------------------------------------

  auto take = [&](int sink, int &turn, bool unread, bool last_read, bool aw_free) {
    auto head = [&](int buffer) {
      const std::deque<int> &queue = queue_[buffer][sink];
      return !queue.empty() && bursts[queue.front()].head_from <= t;
    };
    bool first = head(0), second = head(1);
    if (!first && !second) return -1;
    int buffer = first && second ? turn : (first ? 0 : 1);
    int index = queue_[buffer][sink].front();
    DmaBurst &burst = bursts[index];
    bool discard = to_discard(burst, t);
    bool can = discard ? !unread : (!unread || last_read) && aw_free;
    if (!can) return -1;
    queue_[buffer][sink].pop_front();
    if (first && second) turn ^= 1;
    if (discard) {
      burst.discarded = true;
      release_slot(burst.buffer, t);
      if (sink == SINK_AXI) credit_returns_.push_back({t + 1, 1});
      complete(index, t);
      return -1;
    }
    return index;
  };

  int axi_taken = take(SINK_AXI, axi_turn_, axi_unread_start, axi_last_read,
                       aw_empty_start || aw_handshake);
  if (axi_taken >= 0) {
    axi_burst_ = axi_taken;
    axi_read_ = 0;
    axi_read_from_ = t + 1;
    aw_register_ = axi_taken;
    aw_valid_from_ = t + 1;
  }
  int local_taken = take(SINK_LOCAL, local_turn_, local_unread_start, local_last_read, true);
  if (local_taken >= 0) {
    local_burst_ = local_taken;
    local_read_ = 0;
    local_read_from_ = t + 1;
  }

  if ((reader_idle_start || reader_last) && !reader_queue_.empty() &&
      reader_queue_.front().second < t) {
    reader_ = reader_queue_.front().first;
    reader_beat_ = 0;
    reader_present_ = t + 1;
    reader_queue_.pop_front();
  } else if (reader_last) {
    reader_ = -1;
  }

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------

  auto offers = [&](const EngineChannel &channel) {
    if (!channel.busy || !channel.valid || t < channel.start + 2) return false;
    if (channel.next >= channel.plan.size()) return false;
    if (channel.error_reach != DMA_NEVER && channel.error_reach < t) return false;
    if (channel.stop != DMA_NEVER && channel.stop < t) return false;
    return true;
  };
  auto axi_to_axi = [](const DmaBurst &burst) {
    return burst.source_endpoint == DMA_AXI && burst.destination_endpoint == DMA_AXI;
  };

  auto fits = [&](int number) {
    const EngineChannel &channel = channel_[number];
    if (!offers(channel)) return false;
    const DmaBurst &burst = channel.plan[channel.next];
    int sides = (burst.source_endpoint == DMA_AXI) + (burst.destination_endpoint == DMA_AXI);
    if (slots_[burst.buffer] <= 0) return false;
    if (burst.source_endpoint == DMA_AXI ? ar_queue_start >= AR_QUEUE
                                         : reader_queue_start >= READER_QUEUE)
      return false;
    int needed = sides == 0 ? 0 : number == holder_ ? 2 : holder_ < 0 ? sides : sides + 2;
    return credits_ >= needed;
  };
  auto source_class = [&](int number) {
    const EngineChannel &channel = channel_[number];
    return channel.plan[channel.next].source_endpoint == DMA_AXI ? 0 : 1;
  };

  // Candidate of each source class from its own pointer
  int candidate[2] = {-1, -1};
  for (int kind = 0; kind < 2; ++kind) {
    for (int step = 0; step < 8 && candidate[kind] < 0; ++step) {
      int number = (pointer_[kind] + step) % 8;
      if (fits(number) && source_class(number) == kind) candidate[kind] = number;
    }
  }

  // Class turn when both have a candidate
  int chosen_class = -1;
  if (candidate[0] >= 0 && candidate[1] >= 0) {
    chosen_class = class_turn_;
    class_turn_ ^= 1;
  } else if (candidate[0] >= 0) {
    chosen_class = 0;
  } else if (candidate[1] >= 0) {
    chosen_class = 1;
  }
  int chosen = chosen_class < 0 ? -1 : candidate[chosen_class];

  // Credit hold, decided on the counts at the start of the cycle
  if (holder_ >= 0) {
    if (chosen == holder_ || !offers(channel_[holder_])) holder_ = -1;
  } else if (credits_ < 2 && slots_[0] > 0 && ar_queue_start < AR_QUEUE) {
    for (int step = 0; step < 8 && holder_ < 0; ++step) {
      int number = (pointer_[0] + step) % 8;
      const EngineChannel &channel = channel_[number];
      if (offers(channel) && axi_to_axi(channel.plan[channel.next])) holder_ = number;
    }
  }

  if (chosen >= 0) {
    EngineChannel &channel = channel_[chosen];
    DmaBurst burst = channel.plan[channel.next++];
    int sides = (burst.source_endpoint == DMA_AXI) + (burst.destination_endpoint == DMA_AXI);
    --slots_[burst.buffer];
    credits_ -= sides;
    bursts.push_back(burst);
    int index = int(bursts.size()) - 1;
    if (burst.source_endpoint == DMA_AXI) ar_queue_.push_back({index, t});
    else reader_queue_.push_back({index, t});
    ++channel.taken;
    if (channel.next == channel.plan.size()) channel.last_taken = t;
    pointer_[chosen_class] = (chosen + 1) % 8;
  }

  // ---------------------------------------------------------------------------
  // Finish
  // ---------------------------------------------------------------------------

  for (int number = 0; number < 8; ++number) {
    EngineChannel &channel = channel_[number];
    if (!channel.busy) continue;
    if (!channel.valid) {
      if (t == channel.start + 1) {
        channel.busy = false;
        channel.finish = t;
        finished.push_back({number, true, DMA_CAUSE_INVALID});
      }
      continue;
    }
    int64_t after = DMA_NEVER;
    for (int64_t cycle : {channel.last_taken, channel.error_reach, channel.stop})
      if (cycle != DMA_NEVER && (after == DMA_NEVER || cycle < after)) after = cycle;
    if (after == DMA_NEVER || t <= after) continue;
    int count = 0;
    for (int64_t cycle : channel.counted) count += cycle <= t;
      if (count != channel.taken) continue;
    channel.busy = false;
    channel.finish = t;
    if (channel.error_reach != DMA_NEVER) finished.push_back({number, true, channel.cause});
    else if (channel.stop != DMA_NEVER && channel.stop < t)
      finished.push_back({number, true, DMA_CAUSE_STOPPED});
    else finished.push_back({number, false, 0});
  }

  // ---------------------------------------------------------------------------
  // Memory
  // ---------------------------------------------------------------------------

  const DmaBurst *read = ar_handshake ? &bursts[ar_burst] : nullptr;
  const DmaBurst *write = aw_handshake ? &bursts[aw_burst] : nullptr;
  memory.end_cycle(t, read != nullptr, read ? read->channel : 0, read ? read->source : 0,
                   read ? read->beats : 0, write != nullptr, write ? write->channel : 0,
                   write ? write->destination : 0, write ? write->beats : 0, w_handshake);
}

}  // namespace mvd

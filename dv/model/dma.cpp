// -----------------------------------------------------------------------------
// dma.cpp : DMA channel registers and transfers
// -----------------------------------------------------------------------------

#include <algorithm>
#include <cstdio>
#include <set>

#include "model.h"
#include "units.h"

namespace mvd {

namespace {

constexpr uint32_t BLOCK_BYTES = 0x40;
constexpr uint32_t SUMMARY_OFFSET = 0x200;
constexpr uint32_t CHUNK = 32;

const uint32_t REGISTER_MASK[DMA_REGISTERS] = {
    0xFFFFFFFF, 0xFFFFFFFF, 0xFFFF,     0xFFFF,     0xFFFF, 0xFFFFFFFF,
    0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0x3F,       0x3,    0x77};

const char *const REGISTER_NAME[DMA_REGISTERS] = {
    "SRC",         "DST",         "ACNT", "BCNT", "CCNT",  "SRC_BSTRIDE",
    "DST_BSTRIDE", "SRC_CSTRIDE", "DST_CSTRIDE", "CFG", "CTRL", "STATUS"};

uint64_t endpoint_mask(uint32_t endpoint) {
  switch (endpoint) {
    case DMA_VMEM: return VMEM_BYTES - 1;
    case DMA_DMEM: return DMEM_BYTES - 1;
    default: return 0xFFFFFFFFULL;
  }
}

// One key per 32-byte chunk of an endpoint
uint64_t chunk_key(uint32_t endpoint, uint64_t address) {
  return (uint64_t(endpoint) << 40) | (address / CHUNK);
}

// Response of the testbench memory to a burst over this chunk
uint32_t axi_cause(uint64_t address) {
  if (address >= EXT_BASE && address < EXT_END) return DMA_CAUSE_NONE;
  if (address >= EXT_SLVERR_BASE && address < EXT_SLVERR_END) return DMA_CAUSE_SLVERR;
  return DMA_CAUSE_DECERR;
}

struct Chunk {
  uint64_t source;
  uint64_t destination;
};

// Every 32-byte chunk of a descriptor, in transfer order
std::vector<Chunk> transfer_chunks(const uint32_t *reg) {
  std::vector<Chunk> chunks;
  uint32_t source_endpoint = reg[DMA_CFG] & 3;
  uint32_t destination_endpoint = (reg[DMA_CFG] >> 2) & 3;
  for (uint32_t frame = 0; frame < reg[DMA_CCNT]; ++frame) {
    for (uint32_t row = 0; row < reg[DMA_BCNT]; ++row) {
      uint32_t source = reg[DMA_SRC] + frame * reg[DMA_SRC_CSTRIDE] + row * reg[DMA_SRC_BSTRIDE];
      uint32_t destination =
          reg[DMA_DST] + frame * reg[DMA_DST_CSTRIDE] + row * reg[DMA_DST_BSTRIDE];
      for (uint32_t offset = 0; offset < reg[DMA_ACNT]; offset += CHUNK)
        chunks.push_back({(source + offset) & endpoint_mask(source_endpoint),
                          (destination + offset) & endpoint_mask(destination_endpoint)});
    }
  }
  return chunks;
}

bool descriptor_valid(const uint32_t *reg) {
  for (int index : {DMA_SRC, DMA_DST, DMA_SRC_BSTRIDE, DMA_DST_BSTRIDE, DMA_SRC_CSTRIDE,
                    DMA_DST_CSTRIDE})
    if (reg[index] % CHUNK) return false;
  if (reg[DMA_ACNT] % CHUNK || reg[DMA_ACNT] < CHUNK || reg[DMA_ACNT] > 0xFFE0) return false;
  if (reg[DMA_BCNT] == 0 || reg[DMA_CCNT] == 0) return false;
  return (reg[DMA_CFG] & 3) != 3 && ((reg[DMA_CFG] >> 2) & 3) != 3;
}

}  // namespace

// =============================================================================
// Register writes
// =============================================================================

bool Model::dma_csr(uint32_t number) const { return number >= DMA_CSR_BASE && number < DMA_CSR_END; }

bool Model::dma_apb_write(uint32_t offset, uint32_t value, bool before_run,
                          std::string &problem) {
  uint32_t window = offset - APB_DMA_BASE;
  if (!DMA_BUILT) {
    problem = "APB write to the DMA window while the DMA is not built";
    return false;
  }
  if (window != SUMMARY_OFFSET &&
      (window >= DMA_CHANNELS * BLOCK_BYTES || window % BLOCK_BYTES >= 4 * DMA_REGISTERS)) {
    problem = "APB write to a reserved DMA offset";
    return false;
  }
  DmaWrite write;
  write.cycle = before_run ? -1 : cycle_;
  write.offset = window;
  write.value = value;
  if (before_run && dma_.timing) {
    dma_.setup_writes.push_back({sys_.setup_count - 1, write});
  } else if (before_run) {
    dma_apply(write);
    if (fatal_) {
      problem = messages.empty() ? "DMA set-up write" : messages.back();
      return false;
    }
  } else {
    dma_.writes.push_back(write);
  }
  return true;
}

void Model::dma_csr_write(uint32_t number, uint32_t value) {
  if (!DMA_BUILT) return;
  DmaWrite write;
  write.cycle = issue_ + 4;
  write.issue = issue_;
  write.offset = 4 * (number - DMA_CSR_BASE);
  write.value = value;
  write.core = true;
  dma_.writes.push_back(write);
}

void Model::dma_error(const DmaWrite &write, const std::string &text) {
  char head[64];
  std::snprintf(head, sizeof head, "cycle %lld DMA offset 0x%03x: ", (long long)write.cycle,
                write.offset);
  if (write.core)
    errors_.push_back({write.issue, head + text});
  else
    fatal(head + text);
}

void Model::dma_apply(const DmaWrite &write) {
  if (write.offset == SUMMARY_OFFSET) return;
  int number = int(write.offset / BLOCK_BYTES);
  int index = int(write.offset % BLOCK_BYTES) / 4;
  if (number >= DMA_CHANNELS || index >= DMA_REGISTERS) return;
  DmaChannel &channel = dma_.channel[number];
  if (sys_.background && number >= DMA_BACKGROUND_FIRST) {
    dma_error(write, "write to a channel of the background DMA");
    return;
  }

  if (dma_.timing) {
    bool busy = dma_.engine.busy(number);
    if (index < DMA_CTRL) {
      if (!busy) channel.reg[index] = write.value & REGISTER_MASK[index];
    } else if (index == DMA_STATUS) {
      if (busy) return;
      if (write.value & 2) channel.done = false;
      if (write.value & 4) {
        channel.failed = false;
        channel.cause = 0;
      }
    } else if ((write.value & 3) == 3) {
      dma_error(write, "START and STOP in one write");
    } else if (write.value & 2) {
      dma_.engine.stop(number, write.cycle);
    } else if ((write.value & 1) && !busy) {
      dma_start(number);
      channel.start_cycle = write.cycle;
      channel.timed = true;
      channel.finish = DMA_NEVER;
      channel.core_start = write.core;
      dma_.engine.start(number, write.cycle, channel.reg, descriptor_valid(channel.reg));
    }
    return;
  }

  if (index < DMA_CTRL) {
    if (channel.started) {
      dma_error(write, std::string("write of ") + REGISTER_NAME[index] +
                           " to a channel that may still run");
      return;
    }
    channel.reg[index] = write.value & REGISTER_MASK[index];
    return;
  }

  if (index == DMA_STATUS) {
    if (!(write.value & 6)) return;
    if (channel.started) {
      dma_error(write, "STATUS cleared on a channel that may still run");
      return;
    }
    if (write.value & 2) channel.done = false;
    if (write.value & 4) {
      channel.failed = false;
      channel.cause = 0;
    }
    return;
  }

  if (write.value & 2) {
    dma_error(write, "STOP of a channel leaves its data unknown, so it is not modelled");
    return;
  }
  if (!(write.value & 1)) return;
  if (channel.started) {
    dma_error(write, "START of a channel that may still run");
    return;
  }
  dma_start(number);
}

// Without the engine a channel runs from its START to an unknown cycle, so
// the model holds its bytes until the halt and moves them then.
void Model::dma_start(int number) {
  DmaChannel &channel = dma_.channel[number];
  channel.previous_status = dma_status(number);
  channel.started = true;
  channel.done = false;
  channel.failed = false;
  channel.cause = 0;
  channel.source_bytes.clear();
  channel.destination_bytes.clear();
  if (dma_.start_order.empty()) dma_.inject_at_start = sys_.parity_inject;
  dma_.start_order.push_back(number);
  counters_dma_start(number);
  if (!descriptor_valid(channel.reg)) return;

  uint32_t source_endpoint = channel.reg[DMA_CFG] & 3;
  uint32_t destination_endpoint = (channel.reg[DMA_CFG] >> 2) & 3;
  std::set<uint64_t> sources, destinations;
  for (const Chunk &chunk : transfer_chunks(channel.reg)) {
    sources.insert(chunk_key(source_endpoint, chunk.source));
    destinations.insert(chunk_key(destination_endpoint, chunk.destination));
  }
  channel.source_bytes.assign(sources.begin(), sources.end());
  channel.destination_bytes.assign(destinations.begin(), destinations.end());

  char text[96];
  for (uint64_t key : channel.destination_bytes) {
    uint32_t endpoint = uint32_t(key >> 40);
    uint64_t address = (key & ((1ULL << 40) - 1)) * CHUNK;
    bool background = endpoint == DMA_VMEM   ? in_background_vmem(uint32_t(address))
                      : endpoint == DMA_DMEM ? in_background_dmem(uint32_t(address))
                                             : in_background_ext(address);
    if (background) {
      std::snprintf(text, sizeof text, "DMA channel %d writes a region of the background DMA",
                    number);
      messages.push_back(text);
      fatal_ = true;
      break;
    }
  }

  auto meets = [](const std::vector<uint64_t> &first, const std::vector<uint64_t> &second) {
    std::vector<uint64_t> common;
    std::set_intersection(first.begin(), first.end(), second.begin(), second.end(),
                          std::back_inserter(common));
    return !common.empty();
  };
  if (meets(channel.source_bytes, channel.destination_bytes)) {
    std::snprintf(text, sizeof text, "DMA channel %d reads bytes that it also writes", number);
    messages.push_back(text);
    fatal_ = true;
  }
  for (int other : dma_.start_order) {
    if (other == number) continue;
    const DmaChannel &running = dma_.channel[other];
    if (meets(channel.destination_bytes, running.destination_bytes) ||
        meets(channel.destination_bytes, running.source_bytes) ||
        meets(channel.source_bytes, running.destination_bytes)) {
      std::snprintf(text, sizeof text, "DMA channels %d and %d share bytes while both may run",
                    other, number);
      messages.push_back(text);
      fatal_ = true;
    }
  }
}

// Writes of one cycle: the core's write of a register wins over the APB write
// of the same register, and descriptor writes come before a START
void Model::dma_cycle() {
  if (dma_.timing) {
    dma_timed_cycle();
    return;
  }
  dma_background_step();
  std::vector<DmaWrite> now, later;
  for (const DmaWrite &write : dma_.writes) (write.cycle == cycle_ ? now : later).push_back(write);
  dma_.writes.swap(later);
  if (now.empty()) return;

  std::vector<DmaWrite> kept;
  for (const DmaWrite &write : now) {
    bool lost = false;
    if (!write.core)
      for (const DmaWrite &other : now) lost |= other.core && other.offset == write.offset;
    if (!lost) kept.push_back(write);
  }
  auto late = [](const DmaWrite &write) {
    return write.offset % BLOCK_BYTES >= 4 * DMA_CTRL ? 1 : 0;
  };
  std::stable_sort(kept.begin(), kept.end(), [&late](const DmaWrite &first,
                                                      const DmaWrite &second) {
    return late(first) < late(second);
  });
  for (const DmaWrite &write : kept) dma_apply(write);
}

// =============================================================================
// Register reads
// =============================================================================

uint32_t Model::dma_status(int number) const {
  if (dma_.timing) return dma_timed_status(number);
  const DmaChannel &channel = dma_.channel[number];
  return (channel.done ? 2u : 0u) | (channel.failed ? 4u : 0u) |
         (channel.cause << 4);
}

uint32_t Model::dma_csr_read(uint32_t number) {
  if (!DMA_BUILT) return 0;
  uint32_t window = 4 * (number - DMA_CSR_BASE);

  // Timed by the engine
  if (dma_.timing) {
    if (window == SUMMARY_OFFSET) {
      uint32_t summary = 0;
      for (int channel = 0; channel < DMA_CHANNELS; ++channel) {
        uint32_t status = dma_timed_status(channel);
        summary |= (status & 1u) << channel;
        summary |= ((status >> 1) & 1u) << (8 + channel);
        summary |= ((status >> 2) & 1u) << (16 + channel);
      }
      return summary;
    }
    int channel = int(window / BLOCK_BYTES);
    int index = int(window % BLOCK_BYTES) / 4;
    if (channel >= DMA_CHANNELS || index >= DMA_REGISTERS) return 0;
    const DmaChannel &state = dma_.channel[channel];
    if (index < DMA_CTRL) return state.reg[index];
    if (index == DMA_CTRL) {
      if (state.core_start && state.start_cycle == cycle_) return 1;
      return dma_timed_status(channel) & 1u;
    }
    return dma_timed_status(channel);
  }

  if (window == SUMMARY_OFFSET) {
    uint32_t summary = 0;
    for (int channel = 0; channel < DMA_CHANNELS; ++channel) {
      if (dma_.channel[channel].started) {
        error("csrr of SUMMARY while a DMA channel may still run");
        return 0;
      }
      uint32_t status = dma_status(channel);
      summary |= ((status >> 1) & 1u) << (8 + channel);
      summary |= ((status >> 2) & 1u) << (16 + channel);
    }
    return summary;
  }
  int channel = int(window / BLOCK_BYTES);
  int index = int(window % BLOCK_BYTES) / 4;
  if (channel >= DMA_CHANNELS || index >= DMA_REGISTERS) return 0;
  if (index < DMA_CTRL) return dma_.channel[channel].reg[index];
  if (dma_.channel[channel].started) {
    error(std::string("csrr of ") + REGISTER_NAME[index] + " while its channel may still run");
    return 0;
  }
  return index == DMA_CTRL ? 0 : dma_status(channel);
}

// =============================================================================
// Transfers
// =============================================================================

uint8_t Model::dma_read(uint32_t endpoint, uint64_t address, bool &defined) {
  switch (endpoint) {
    case DMA_VMEM: defined = com_.vmem_defined[address]; return com_.vmem[address];
    case DMA_DMEM: defined = com_.dmem_defined[address]; return com_.dmem[address];
    default: {
      auto found = sys_.ext.find(address);
      defined = found != sys_.ext.end();
      return defined ? found->second : 0;
    }
  }
}

void Model::dma_write(uint32_t endpoint, uint64_t address, uint8_t value, bool defined) {
  switch (endpoint) {
    case DMA_VMEM:
      for (Arch *state : {&vis_, &com_}) {
        state->vmem[address] = value;
        state->vmem_defined[address] = defined;
      }
      sys_.ram_bad[address] = (dma_.inject_at_start >> (address % uint64_t(vbytes_))) & 1;
      break;
    case DMA_DMEM:
      for (Arch *state : {&vis_, &com_}) {
        state->dmem[address] = value;
        state->dmem_defined[address] = defined;
      }
      break;
    default:
      if (defined) sys_.ext[address] = value;
      else sys_.ext.erase(address);
      break;
  }
}

void Model::dma_forget(const DmaChannel &channel) {
  for (uint64_t key : channel.destination_bytes) {
    uint32_t endpoint = uint32_t(key >> 40);
    uint64_t base = (key & ((1ULL << 40) - 1)) * CHUNK;
    for (uint32_t offset = 0; offset < CHUNK; ++offset) dma_write(endpoint, base + offset, 0, false);
  }
}

void Model::dma_transfer(int number) {
  DmaChannel &channel = dma_.channel[number];
  char text[128];
  if (!descriptor_valid(channel.reg)) {
    channel.failed = true;
    channel.cause = DMA_CAUSE_INVALID;
    return;
  }
  uint32_t source_endpoint = channel.reg[DMA_CFG] & 3;
  uint32_t destination_endpoint = (channel.reg[DMA_CFG] >> 2) & 3;

  bool timing = false;
  uint32_t cause = dma_first_error(channel, timing);
  if (timing) {
    std::snprintf(text, sizeof text,
                  "DMA channel %d has a write error ahead of a read error, so its cause "
                  "depends on timing", number);
    messages.push_back(text);
    fatal_ = true;
  }
  if (cause) {
    channel.failed = true;
    channel.cause = cause;
    dma_forget(channel);
    return;
  }

  if (destination_endpoint == DMA_VMEM && dma_.inject_changed &&
      dma_.inject_at_start != sys_.parity_inject) {
    std::snprintf(text, sizeof text,
                  "parity injection changed while DMA channel %d may write the VMEM", number);
    messages.push_back(text);
    fatal_ = true;
  }
  for (const Chunk &chunk : transfer_chunks(channel.reg)) {
    for (uint32_t offset = 0; offset < CHUNK; ++offset) {
      bool defined = false;
      uint8_t value = dma_read(source_endpoint, chunk.source + offset, defined);
      dma_write(destination_endpoint, chunk.destination + offset, value, defined);
    }
  }
  channel.done = true;
}

// Cause of the first failing chunk, where a read error is seen ahead of a
// later write error
uint32_t Model::dma_first_error(const DmaChannel &channel, bool &timing) {
  uint32_t source_endpoint = channel.reg[DMA_CFG] & 3;
  uint32_t destination_endpoint = (channel.reg[DMA_CFG] >> 2) & 3;
  std::vector<Chunk> chunks = transfer_chunks(channel.reg);

  // First failing chunk on the read side and on the write side
  size_t read_fail = chunks.size(), write_fail = chunks.size();
  uint32_t read_cause = 0, write_cause = 0;
  for (size_t index = 0; index < chunks.size(); ++index) {
    const Chunk &chunk = chunks[index];
    if (read_fail == chunks.size()) {
      if (source_endpoint == DMA_AXI && axi_cause(chunk.source)) {
        read_fail = index;
        read_cause = axi_cause(chunk.source);
      }
      if (source_endpoint == DMA_VMEM) {
        for (uint32_t offset = 0; offset < CHUNK; ++offset) {
          if (sys_.ram_bad[chunk.source + offset]) {
            read_fail = index;
            read_cause = DMA_CAUSE_PARITY;
          }
        }
      }
    }
    if (write_fail == chunks.size() && destination_endpoint == DMA_AXI &&
        axi_cause(chunk.destination)) {
      write_fail = index;
      write_cause = axi_cause(chunk.destination);
    }
  }

  // A write error ahead of the first read error may be seen before or after it
  timing = write_fail < read_fail && read_fail < chunks.size();
  if (read_fail == chunks.size() && write_fail == chunks.size()) return DMA_CAUSE_NONE;
  return read_fail <= write_fail ? read_cause : write_cause;
}

// Every started channel runs to its end once the core has halted, and the
// status of each channel that the program owns is logged with the halt
void Model::dma_finish() {
  if (!DMA_BUILT) return;
  if (dma_.timing) {
    dma_timed_finish();
    return;
  }
  dma_background_finish();
  for (int number : dma_.start_order) {
    dma_transfer(number);
    dma_.channel[number].started = false;
  }
  dma_.start_order.clear();
  int owned = sys_.background ? DMA_BACKGROUND_FIRST : DMA_CHANNELS;
  for (int number = 0; number < owned; ++number) {
    char text[16];
    std::snprintf(text, sizeof text, "G %x %02x", number, dma_status(number));
    log(cycle_, text);
  }
}

// Program accesses to bytes that a started channel owns
bool Model::dma_owns(uint32_t endpoint, uint64_t address, bool write) const {
  uint64_t key = chunk_key(endpoint, address);
  for (int number : dma_.start_order) {
    const DmaChannel &channel = dma_.channel[number];
    if (write && std::binary_search(channel.source_bytes.begin(), channel.source_bytes.end(), key))
      return true;
    if (std::binary_search(channel.destination_bytes.begin(), channel.destination_bytes.end(),
                           key))
      return true;
  }
  return false;
}

// =============================================================================
// Events
// =============================================================================

uint32_t Model::dma_event_lines() {
  uint32_t lines = dma_.event_lines;
  dma_.event_lines = 0;
  return lines;
}

// =============================================================================
// Timed by the engine
// =============================================================================

// STATUS reads the previous transfer up to the START, BUSY up to the finish
// cycle F, and the end from F + 1
uint32_t Model::dma_timed_status(int number) const {
  const DmaChannel &channel = dma_.channel[number];
  if (channel.timed && cycle_ <= channel.start_cycle) return channel.previous_status;
  if (channel.timed && (channel.finish == DMA_NEVER || cycle_ <= channel.finish)) return 1;
  return (channel.done ? 2u : 0u) | (channel.failed ? 4u : 0u) | (channel.cause << 4);
}

void Model::dma_timed_cycle() {
  std::vector<DmaWrite> now, later;
  for (const DmaWrite &write : dma_.writes) (write.cycle == cycle_ ? now : later).push_back(write);
  dma_.writes.swap(later);
  std::vector<DmaWrite> kept;
  for (const DmaWrite &write : now) {
    bool lost = false;
    if (!write.core)
      for (const DmaWrite &other : now) lost |= other.core && other.offset == write.offset;
    if (!lost) kept.push_back(write);
  }
  auto late = [](const DmaWrite &write) {
    return write.offset % BLOCK_BYTES >= 4 * DMA_CTRL ? 1 : 0;
  };
  std::stable_sort(kept.begin(), kept.end(), [&late](const DmaWrite &first,
                                                      const DmaWrite &second) {
    return late(first) < late(second);
  });
  for (const DmaWrite &write : kept) dma_apply(write);

  // Channels that finished before this cycle give their bytes back
  std::vector<int> order;
  for (int number : dma_.start_order) {
    DmaChannel &channel = dma_.channel[number];
    if (channel.finish != DMA_NEVER && cycle_ > channel.finish) channel.started = false;
    else order.push_back(number);
  }
  dma_.start_order.swap(order);

  std::vector<std::pair<int64_t, uint32_t>> events;
  for (const auto &event : dma_.events) {
    if (event.first == cycle_) dma_.event_lines |= event.second;
    else events.push_back(event);
  }
  dma_.events.swap(events);

  DmaEngine &engine = dma_.engine;
  engine.step(cycle_, sys_.vmem_free, sys_.dmem_free, sys_.ram_bad);

  // Data of every burst that completed with its writes
  for (int index : engine.completed) {
    const DmaBurst &burst = engine.bursts[index];
    uint64_t source_mask = burst.source_endpoint == DMA_VMEM   ? VMEM_BYTES - 1
                           : burst.source_endpoint == DMA_DMEM ? DMEM_BYTES - 1
                                                               : 0xFFFFFFFFULL;
    uint64_t destination_mask = burst.destination_endpoint == DMA_VMEM   ? VMEM_BYTES - 1
                                : burst.destination_endpoint == DMA_DMEM ? DMEM_BYTES - 1
                                                                         : 0xFFFFFFFFULL;
    for (uint64_t offset = 0; offset < uint64_t(burst.beats) * CHUNK; ++offset) {
      bool defined = false;
      uint8_t value = dma_read(burst.source_endpoint, (burst.source + offset) & source_mask,
                               defined);
      dma_write(burst.destination_endpoint, (burst.destination + offset) & destination_mask,
                value, defined);
    }
  }

  for (const DmaFinish &end : engine.finished) {
    DmaChannel &channel = dma_.channel[end.channel];
    channel.finish = cycle_;
    channel.done = !end.error;
    channel.failed = end.error;
    channel.cause = end.cause;
    if (end.error) dma_forget(channel);
    uint32_t config = channel.reg[DMA_CFG];
    uint32_t lines = 0;
    if (channel.done && ((config >> 4) & 1)) lines |= 1u << 29;
    if (channel.failed && ((config >> 5) & 1)) lines |= 1u << 30;
    if (lines) dma_.events.push_back({cycle_ + 1, lines});
  }

  // Manager-port beats for CNT_DMA_BEATS, counted from the clear in E - 3
  if (cycle_ >= -3 && cycle_ < 0) dma_.preroll_beats[cycle_ + 3] += uint32_t(engine.beats);
  if (cycle_ >= 0) counters_.now[CNT_DMA_BEATS] += uint32_t(engine.beats);
}

// Set-up writes take their APB access cycles, three cycles apart and ending
// 12 cycles before E, and a channel that they start runs from there
void Model::dma_preroll() {
  if (dma_.background_timed && !dma_.background_starts.empty()) {
    for (cycle_ = std::min<int64_t>(dma_.background_starts.front().first, 0); cycle_ < 0;
         ++cycle_)
      dma_background_step();
    cycle_ = 0;
  }
  if (!dma_.timing) return;
  if (dma_.engine.memory.settings.delay > 0) {
    if (!dma_.setup_writes.empty()) {
      messages.push_back("a DMA set-up write with random AXI delays, whose draws start at E - 1");
      fatal_ = true;
      return;
    }
    AxiMemory &memory = dma_.engine.memory;
    memory.reseed();
    memory.end_cycle(-1, false, 0, 0, 0, false, 0, 0, 0, false);
    return;
  }
  if (dma_.setup_writes.empty()) return;
  int64_t first = 0;
  for (auto &entry : dma_.setup_writes) {
    entry.second.cycle = -12 - 3 * int64_t(sys_.setup_count - 1 - entry.first);
    dma_.writes.push_back(entry.second);
    first = std::min(first, entry.second.cycle);
  }
  for (cycle_ = first; cycle_ < 0; ++cycle_) dma_timed_cycle();
  cycle_ = 0;
}

// After the halt every port half is free, and the channels run to their end
void Model::dma_timed_finish() {
  int64_t halt = cycle_;
  for (int half = 0; half < 2; ++half) sys_.vmem_free[half] = sys_.dmem_free[half] = true;
  for (++cycle_; !dma_.engine.idle() && cycle_ < halt + 1000000; ++cycle_) {
    dma_timed_cycle();
    dma_.drain_beats += counters_.now[CNT_DMA_BEATS];
    counters_.now[CNT_DMA_BEATS] = 0;
    uint32_t lines = dma_event_lines();
    if (lines) {
      irq_pending_ |= lines;
      irq_out_update(cycle_ + 1);
    }
  }
  for (const auto &event : dma_.events) {
    irq_pending_ |= event.second;
    irq_out_update(event.first + 1);
  }
  dma_.events.clear();
  if (!dma_.engine.idle()) {
    messages.push_back("DMA channels still busy a million cycles after the halt");
    fatal_ = true;
  }
  ++cycle_;
  for (int number : dma_.start_order) dma_.channel[number].started = false;
  dma_.start_order.clear();
  int owned = sys_.background ? DMA_BACKGROUND_FIRST : DMA_CHANNELS;
  for (int number = 0; number < owned; ++number) {
    char text[16];
    std::snprintf(text, sizeof text, "G %x %02x", number, dma_status(number));
    log(halt, text);
  }
  cycle_ = halt;
}

// =============================================================================
// Background channels
// =============================================================================

// The testbench's descriptors of channels 4 to 7, which move their region
// eight times over
static void background_registers(int number, uint32_t *reg) {
  static const uint32_t SOURCE[4] = {0x8E000000, 0x18000, 0x8E020000, 0x5000};
  static const uint32_t TARGET[4] = {0x38000, 0x8E010000, 0xD000, 0x8E030000};
  static const uint32_t BYTES[4] = {4096, 4096, 2048, 2048};
  static const uint32_t CONFIG[4] = {0x4, 0x1, 0x8, 0x2};
  int index = number - DMA_BACKGROUND_FIRST;
  for (int field = 0; field < DMA_REGISTERS; ++field) reg[field] = 0;
  reg[DMA_SRC] = SOURCE[index];
  reg[DMA_DST] = TARGET[index];
  reg[DMA_ACNT] = BYTES[index];
  reg[DMA_BCNT] = 1;
  reg[DMA_CCNT] = 8;
  reg[DMA_CFG] = CONFIG[index];
}

// Only the beats of the background channels are counted, so a program channel
// or random delays on the manager port leave CNT_DMA_BEATS unknown
void Model::dma_background_step() {
  if (!dma_.background_timed) return;
  auto &starts = dma_.background_starts;
  DmaEngine &engine = dma_.engine;
  while (dma_.background_next < starts.size() && starts[dma_.background_next].first <= cycle_) {
    const auto &start = starts[dma_.background_next++];
    if (start.first != cycle_) continue;
    if (engine.busy(start.second)) {
      if (dma_.background_conflict.empty()) {
        char text[96];
        std::snprintf(text, sizeof text,
                      "background START of channel %d in cycle %lld while the engine still runs it",
                      start.second, (long long)start.first);
        dma_.background_conflict = text;
      }
      continue;
    }
    uint32_t reg[DMA_REGISTERS];
    background_registers(start.second, reg);
    engine.start(start.second, cycle_, reg, true);
  }
  engine.step(cycle_, sys_.vmem_free, sys_.dmem_free, sys_.ram_bad);
  if (cycle_ >= -3 && cycle_ < 0) dma_.preroll_beats[cycle_ + 3] += uint32_t(engine.beats);
  if (cycle_ >= 0) counters_.now[CNT_DMA_BEATS] += uint32_t(engine.beats);
}

void Model::dma_background_finish() {
  if (!dma_.background_timed) return;
  int64_t halt = cycle_;
  for (int half = 0; half < 2; ++half) sys_.vmem_free[half] = sys_.dmem_free[half] = true;
  for (++cycle_; cycle_ < halt + 10000000; ++cycle_) {
    if (dma_.engine.idle() && dma_.background_next >= dma_.background_starts.size()) break;
    dma_background_step();
    dma_.drain_beats += counters_.now[CNT_DMA_BEATS];
    counters_.now[CNT_DMA_BEATS] = 0;
  }
  if (!dma_.engine.idle() && dma_.background_conflict.empty())
    dma_.background_conflict = "background channels still busy after the halt";
  cycle_ = halt;
}

}  // namespace mvd

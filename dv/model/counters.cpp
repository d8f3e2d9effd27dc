// -----------------------------------------------------------------------------
// counters.cpp : debug counters and their end-of-test values
// -----------------------------------------------------------------------------

#include <cstdio>

#include "keys.h"
#include "model.h"
#include "units.h"

namespace mvd {

namespace {

// The testbench writes CNT_CTRL with RUN and CLEAR in this cycle before E
constexpr int64_t CLEAR_LEAD = 3;

// o_halted stays high until this cycle after E
constexpr int64_t RUN_HALTED_END = 2;

constexpr uint32_t CTRL_RUN = 1u << 0;
constexpr uint32_t CTRL_CLEAR = 1u << 1;

}  // namespace

// =============================================================================
// Cycle steps
// =============================================================================

// o_halted rises with H and falls two cycles after a RUN write, as it does
// after the first RUN
bool Model::counters_halted() const {
  return cycle_ < RUN_HALTED_END || halted_ || counters_.halted_before;
}

// The state left by the testbench's clear at the end of E - 3, stepped over
// the halted cycles up to E
void Model::counters_begin() {
  counters_.held = CounterValues();
  counters_.previous[CNT_HOLD_DEBUG] = 1;
  counters_.previous[CNT_DMA_BEATS] = dma_.preroll_beats[0];
  int64_t first = cycle_;
  for (cycle_ = -CLEAR_LEAD + 1; cycle_ < 0; ++cycle_) {
    counters_.now[CNT_DMA_BEATS] = dma_.preroll_beats[cycle_ + CLEAR_LEAD];
    counters_end_cycle();
  }
  cycle_ = first;
  counters_.running = true;
}

// An event is counted at the end of the cycle after it. A CLEAR written in
// this cycle drops the events of the cycle before, and RUN changes from the
// next cycle.
void Model::counters_end_cycle() {
  Counters &state = counters_;
  CounterValues &held = state.held;
  if (counters_halted()) state.now[CNT_HOLD_DEBUG] = 1;

  bool write = state.core_write || state.apb_write;
  uint32_t value = state.core_write ? state.core_value : state.apb_value;
  if (write && (value & CTRL_CLEAR)) {
    held.cycle = 0;
    for (uint32_t &count : held.count) count = 0;
  } else if (held.run) {
    ++held.cycle;
    for (int index = 0; index < COUNTERS; ++index) held.count[index] += state.previous[index];
  }
  if (write) {
    held.run = value & CTRL_RUN;
    if (!state.dma_channels.empty() && state.beats_unknown.empty())
      state.beats_unknown = "CNT_CTRL written while a program DMA channel may move beats";
  }

  for (int index = 0; index < COUNTERS; ++index) {
    state.previous[index] = state.now[index];
    state.now[index] = 0;
  }
  state.core_write = false;
  state.apb_write = false;
  state.halted_before = halted_;

  // The values of the last halt, held in H + 1
  if (cycle_ >= 0 && cycle_ == final_halt_) {
    state.at_halt = held;
    state.halt_taken = true;
  }
}

// =============================================================================
// Reads and writes
// =============================================================================

uint32_t Model::counters_read(uint32_t number) {
  const CounterValues &held = counters_.held;
  if (number == CSR_CNT_CTRL && counters_.core_write) return counters_.core_value & CTRL_RUN;
  if (number == CSR_CNT_CTRL) return held.run ? CTRL_RUN : 0;
  if (number == CSR_CNT_CYCLE_LO) return uint32_t(held.cycle);
  if (number == CSR_CNT_CYCLE_HI) return uint32_t(held.cycle >> 32);
  if (number < CSR_CNT_FIRST || number >= CSR_CNT_FIRST + COUNTERS) return 0;

  int index = int(number - CSR_CNT_FIRST);
  if (index == CNT_DMA_BEATS && (sys_.background || !counters_.dma_channels.empty()))
    error("csrr of CNT_DMA_BEATS while DMA channels may move beats");
  return held.count[index];
}

// A csrw takes effect at the end of its commit cycle and wins over an APB
// write of the same cycle
void Model::counters_csr_write(uint32_t number, uint32_t value) {
  Write write;
  write.vis = issue_ + 4;
  write.commit = issue_ + 4;
  write.keys = {K_CSR + int(number)};
  write.apply = [this, number, value](Arch &state) {
    if (&state != &com_ || number != CSR_CNT_CTRL) return;
    counters_.core_write = true;
    counters_.core_value = value;
  };
  char text[32];
  std::snprintf(text, sizeof text, "C %03x %08x", number, value);
  write.event = text;
  emit(std::move(write));
}

// Set-up writes come before the testbench's clear, so only their order matters
bool Model::counters_apb_write(uint32_t offset, uint32_t value, bool before_run,
                               std::string &problem) {
  uint32_t word = (offset - APB_CNT_BASE) / 4;
  if (word == 1 || word >= CSR_CNT_FIRST - CSR_CNT_CTRL + COUNTERS) {
    problem = "APB write to a reserved word of the counter window";
    return false;
  }
  if (before_run || offset != APB_CNT_BASE) return true;
  counters_.apb_write = true;
  counters_.apb_value = value;
  return true;
}

// =============================================================================
// DMA beats
// =============================================================================

void Model::counters_dma_start(int number) {
  if (dma_.timing) return;
  counters_.dma_channels.push_back(number);
  if (!counters_.running && counters_.beats_unknown.empty())
    counters_.beats_unknown = "a DMA channel started in the APB set-up, before the clear";
}

// Beats of the program's transfers once every channel is idle. A transfer that
// ends with an AXI or parity error stops at a point that depends on timing.
bool Model::counters_dma_beats(uint32_t &beats) {
  const CounterValues &held = counters_.held;
  beats = held.count[CNT_DMA_BEATS];
  if (!counters_.beats_unknown.empty()) return false;

  // Timed by the engine, every beat up to the end of the last channel
  if (dma_.timing || dma_.background_timed) {
    if (dma_.background_timed && !counters_.dma_channels.empty()) {
      counters_.beats_unknown = "a program DMA channel beside the background DMA";
      return false;
    }
    // The testbench starts a channel again only once it has read its end, so
    // a START that finds the channel busy shows timing that the run did not have
    if (!dma_.background_conflict.empty()) {
      messages.push_back("CNT_DMA_BEATS beside the background DMA: " + dma_.background_conflict);
      fatal_ = true;
      return false;
    }
    beats += counters_.previous[CNT_DMA_BEATS] + counters_.now[CNT_DMA_BEATS];
    if (held.run) beats += uint32_t(dma_.drain_beats);
    return true;
  }
  uint32_t moved = 0;
  for (int number : counters_.dma_channels) {
    const DmaChannel &channel = dma_.channel[number];
    if (channel.failed && channel.cause == DMA_CAUSE_INVALID) continue;
    if (!channel.done) {
      char text[64];
      std::snprintf(text, sizeof text, "DMA channel %d ended with an error", number);
      counters_.beats_unknown = text;
      return false;
    }
    uint32_t chunks = channel.reg[DMA_ACNT] / 32 * channel.reg[DMA_BCNT] * channel.reg[DMA_CCNT];
    if ((channel.reg[DMA_CFG] & 3) == DMA_AXI) moved += chunks;
    if (((channel.reg[DMA_CFG] >> 2) & 3) == DMA_AXI) moved += chunks;
  }
  if (held.run) beats += moved;
  return true;
}

// =============================================================================
// End of the test
// =============================================================================

// K events carry the values held in the cycle after the last halt.
// CNT_DMA_BEATS is known only without the background DMA, whose beats depend
// on timing.
void Model::counters_halt() {
  if (!counters_.halt_taken) counters_end_cycle();
  if (!counters_.halt_taken) {
    messages.push_back("debug counters: the test ends without a final halt");
    fatal_ = true;
    return;
  }
  const CounterValues &values = counters_.at_halt;
  char text[32];
  auto emit_value = [&](uint32_t number, uint32_t value) {
    std::snprintf(text, sizeof text, "K %03x %08x", number, value);
    log(final_halt_, text);
  };
  emit_value(CSR_CNT_CTRL, values.run ? CTRL_RUN : 0);
  emit_value(CSR_CNT_CYCLE_LO, uint32_t(values.cycle));
  emit_value(CSR_CNT_CYCLE_HI, uint32_t(values.cycle >> 32));
  for (int index = 0; index < CNT_DMA_BEATS; ++index)
    emit_value(CSR_CNT_FIRST + uint32_t(index), values.count[index]);

  if (sys_.background && !(dma_.background_timed && dma_.engine.memory.settings.delay == 0))
    return;
  uint32_t beats = 0;
  if (!counters_dma_beats(beats)) {
    if (sys_.background) return;
    messages.push_back("CNT_DMA_BEATS is not fixed without the background DMA: " +
                       counters_.beats_unknown);
    fatal_ = true;
    return;
  }
  emit_value(CSR_CNT_FIRST + CNT_DMA_BEATS, beats);
}

}  // namespace mvd

// -----------------------------------------------------------------------------
// dma_engine.h : cycle timing of the DMA engine and its AXI memory
// -----------------------------------------------------------------------------

#pragma once

#include <cstddef>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <vector>

namespace mvd {

// A cycle not reached yet, below every cycle of a run and its set-up
constexpr int64_t DMA_NEVER = INT64_MIN / 2;

// =============================================================================
// Testbench memory on the manager port
// =============================================================================

// The settings of the testbench memory, taken from the test's plusargs
struct AxiSettings {
  int latency = 0;
  int delay = 0;
  bool reorder = false;
  int seed = 1;
  int ar_period = 0;
};

struct AxiMemory {
  struct Burst {
    int id = 0;
    int beats = 0;
    int beat = 0;
    uint32_t resp = 0;
    int64_t ready = 0;
  };
  struct Response {
    int id = 0;
    uint32_t resp = 0;
    int64_t ready = 0;
  };

  AxiSettings settings;
  uint32_t random_state = 0x2545F491;
  std::deque<Burst> reads;
  std::deque<Burst> writes;
  std::deque<Response> responses;
  int write_beats = 0;

  // Outputs in the current cycle
  bool arready = true;
  bool awready = true;
  bool wready = true;
  bool rvalid = false;
  int rid = 0;
  uint32_t rresp = 0;
  bool rlast = false;
  bool bvalid = false;
  int bid = 0;
  uint32_t bresp = 0;

  void reseed();
  uint32_t next();
  int delay();
  bool ready();
  static uint32_t response(uint64_t address, int beats);
  void end_cycle(int64_t cycle, bool ar, int ar_id, uint64_t ar_address, int ar_beats, bool aw,
                 int aw_id, uint64_t aw_address, int aw_beats, bool w);
};

// =============================================================================
// Engine
// =============================================================================

enum DmaSink { SINK_AXI = 0, SINK_LOCAL = 1 };

struct DmaBurst {
  int channel = 0;
  uint32_t source_endpoint = 0;
  uint32_t destination_endpoint = 0;
  uint64_t source = 0;
  uint64_t destination = 0;
  int beats = 0;
  int buffer = 0;
  int sink = 0;
  int position = 0;

  int64_t head_from = -1;
  int64_t marked_from = DMA_NEVER;
  int r_beats = 0;
  bool discarded = false;
};

struct EngineChannel {
  bool busy = false;
  int64_t start = -1;
  bool valid = false;
  std::vector<DmaBurst> plan;
  size_t next = 0;
  int taken = 0;
  std::vector<int64_t> counted;
  int64_t last_taken = DMA_NEVER;
  int64_t error_reach = DMA_NEVER;
  uint32_t cause = 0;
  int rank = 0;
  int64_t stop = DMA_NEVER;
  int64_t finish = -1;
};

struct LineWrite {
  int burst = 0;
  uint32_t endpoint = 0;
  int half = 0;
  int64_t ready = 0;
  bool last = false;
};

struct WBeat {
  int burst = 0;
  int64_t ready = 0;
};

struct DmaFinish {
  int channel = 0;
  bool error = false;
  uint32_t cause = 0;
};

class DmaEngine {
 public:
  AxiMemory memory;

  void start(int channel, int64_t cycle, const uint32_t *registers, bool valid);
  void stop(int channel, int64_t cycle);
  bool busy(int channel) const { return channel_[channel].busy; }
  bool idle() const;

  // One cycle with the free halves of the VMEM and DMEM ports. Bursts that
  // complete with data and channels that finish are returned.
  void step(int64_t cycle, const bool *vmem_free, const bool *dmem_free,
            const std::vector<uint8_t> &ram_bad);

  std::vector<int> completed;
  std::vector<DmaFinish> finished;
  int beats = 0;
  std::vector<DmaBurst> bursts;

 private:
  bool to_discard(const DmaBurst &burst, int64_t cycle) const;
  void reach(int channel, int64_t cycle, uint32_t cause, int rank);
  void complete(int burst, int64_t cycle);
  void release_slot(int buffer, int64_t cycle);

  EngineChannel channel_[8];

  // Round-robin pointers of the AXI and local source classes, and the class
  // whose turn it is when both have a candidate
  int pointer_[2] = {0, 0};
  int class_turn_ = 0;

  // Channel from AXI to AXI that the credits are held for, or -1
  int holder_ = -1;

  // Counts and their returns, which the scheduler sees from the given cycle
  int slots_[2] = {16, 8};
  int credits_ = 16;
  std::vector<std::pair<int64_t, int>> slot_returns_;
  std::vector<std::pair<int64_t, int>> credit_returns_;

  // AXI read
  std::deque<std::pair<int, int64_t>> ar_queue_;
  int ar_register_ = -1;
  int64_t ar_valid_from_ = 0;
  std::vector<int> reads_out_;

  // Local reader
  std::deque<std::pair<int, int64_t>> reader_queue_;
  int reader_ = -1;
  int reader_beat_ = 0;
  int64_t reader_present_ = 0;

  // Sink queues by buffer and sink
  std::deque<int> queue_[2][2];

  // AXI write engine
  int axi_turn_ = 0;
  int axi_burst_ = -1;
  int axi_read_ = 0;
  int64_t axi_read_from_ = 0;
  int axi_in_flight_ = 0;
  int aw_register_ = -1;
  int64_t aw_valid_from_ = 0;
  std::deque<WBeat> w_queue_;
  int w_register_ = -1;
  int64_t w_valid_from_ = 0;
  std::vector<int> writes_out_;

  // Local writer
  int local_turn_ = 0;
  int local_burst_ = -1;
  int local_read_ = 0;
  int64_t local_read_from_ = 0;
  std::deque<LineWrite> lines_;

  // Buffer read ports, VMEM port and DMEM turn
  int port_turn_[2] = {0, 0};
  int vmem_turn_ = 0;
  int vmem_held_ = -1;
  int dmem_turn_ = 0;
};

}  // namespace mvd

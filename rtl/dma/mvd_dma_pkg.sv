// -----------------------------------------------------------------------------
// mvd_dma_pkg.sv
// Internal types of the DMA engine
// -----------------------------------------------------------------------------

package mvd_dma_pkg;

  import mvd_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int BEATS_W = 5;
  localparam int ROW_BEATS_W = DMA_COUNT_W - 5;
  localparam int POS_W = 4;
  localparam int SLOT_ROWS = DMA_BURST_MAX / 2;
  localparam int RB_SLOTS = 16;
  localparam int LB_SLOTS = 8;
  localparam int OUTSTAND_W = 6;
  localparam int CREDIT_W = 5;

  // Buffer sinks
  localparam int SINK_AXI = 0;
  localparam int SINK_LOCAL = 1;

  // ===========================================================================
  // Types
  // ===========================================================================

  // Descriptor of one channel as held in its registers
  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  src;
    logic [AXI_ADDR_W-1:0]  dst;
    logic [DMA_COUNT_W-1:0] acnt;
    logic [DMA_COUNT_W-1:0] bcnt;
    logic [DMA_COUNT_W-1:0] ccnt;
    logic [AXI_ADDR_W-1:0]  src_bstride;
    logic [AXI_ADDR_W-1:0]  dst_bstride;
    logic [AXI_ADDR_W-1:0]  src_cstride;
    logic [AXI_ADDR_W-1:0]  dst_cstride;
    logic [1:0]             src_ep;
    logic [1:0]             dst_ep;
    logic                   done_ie;
    logic                   err_ie;
  } dma_desc_t;

  // One burst of one row, at most DMA_BURST_MAX beats
  typedef struct packed {
    logic [DMA_CH_W-1:0]   ch;
    logic [1:0]            src_ep;
    logic [1:0]            dst_ep;
    logic [AXI_ADDR_W-1:0] src_addr;
    logic [AXI_ADDR_W-1:0] dst_addr;
    logic [BEATS_W-1:0]    beats;
  } dma_burst_t;

  // What the sink of a buffer slot needs. Beat k of the slot sits at
  // position k + par modulo 16, bank position[0], so that a 64-byte line of
  // the local side is one buffer row. Position 16 of a burst that starts at
  // an odd position takes the free row of position 0.
  typedef struct packed {
    logic [DMA_CH_W-1:0]   ch;
    logic [1:0]            dst_ep;
    logic [AXI_ADDR_W-1:0] dst_addr;
    logic [BEATS_W-1:0]    beats;
    logic                  par;
  } dma_slot_t;

  // Read request of the local reader
  typedef struct packed {
    logic [DMA_CH_W-1:0]    ch;
    logic [1:0]             ep;
    logic [VMEM_ADDR_W-1:0] addr;
    logic [BEATS_W-1:0]     beats;
    logic [3:0]             slot;
  } dma_local_rd_t;

  // AXI address of a read or write burst
  typedef struct packed {
    logic [DMA_CH_W-1:0]   ch;
    logic [AXI_ADDR_W-1:0] addr;
    logic [BEATS_W-1:0]    beats;
  } dma_axi_addr_t;

  // Error report of an engine
  typedef struct packed {
    logic                valid;
    logic [DMA_CH_W-1:0] ch;
    logic [2:0]          cause;
  } dma_err_t;

  // Completion of one burst
  typedef struct packed {
    logic                valid;
    logic [DMA_CH_W-1:0] ch;
  } dma_done_t;

endpackage

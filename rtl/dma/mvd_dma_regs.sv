// -----------------------------------------------------------------------------
// mvd_dma_regs.sv
// DMA channel registers on the CSR and APB windows
// -----------------------------------------------------------------------------

module mvd_dma_regs
  import mvd_pkg::*;
  import mvd_dma_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // CSR bus
    input  csr_addr_t                       i_csr_rd_addr,
    output logic         [      WORD_W-1:0] o_csr_rd_data,
    input  csr_wr_t                         i_csr_wr,
    // APB window
    input  apb_win_req_t                    i_apb_req,
    output apb_win_rsp_t                    o_apb_rsp,
    // Channels
    output dma_desc_t                       o_desc        [DMA_CHANNELS],
    output logic         [DMA_CHANNELS-1:0] o_start,
    output logic         [DMA_CHANNELS-1:0] o_stop,
    input  logic         [DMA_CHANNELS-1:0] i_busy,
    input  logic         [DMA_CHANNELS-1:0] i_finish,
    input  logic         [DMA_CHANNELS-1:0] i_finish_error,
    input  logic         [             2:0] i_finish_cause[DMA_CHANNELS],
    // Events
    output logic                            o_done_event,
    output logic                            o_error_event
);

  localparam int REGS = 12;
  localparam int REG_W = 4;

  localparam logic [REG_W-1:0] R_SRC = REG_W'(DMA_SRC >> 2);
  localparam logic [REG_W-1:0] R_DST = REG_W'(DMA_DST >> 2);
  localparam logic [REG_W-1:0] R_ACNT = REG_W'(DMA_ACNT >> 2);
  localparam logic [REG_W-1:0] R_BCNT = REG_W'(DMA_BCNT >> 2);
  localparam logic [REG_W-1:0] R_CCNT = REG_W'(DMA_CCNT >> 2);
  localparam logic [REG_W-1:0] R_SRC_BSTRIDE = REG_W'(DMA_SRC_BSTRIDE >> 2);
  localparam logic [REG_W-1:0] R_DST_BSTRIDE = REG_W'(DMA_DST_BSTRIDE >> 2);
  localparam logic [REG_W-1:0] R_SRC_CSTRIDE = REG_W'(DMA_SRC_CSTRIDE >> 2);
  localparam logic [REG_W-1:0] R_DST_CSTRIDE = REG_W'(DMA_DST_CSTRIDE >> 2);
  localparam logic [REG_W-1:0] R_CFG = REG_W'(DMA_CFG >> 2);
  localparam logic [REG_W-1:0] R_CTRL = REG_W'(DMA_CTRL >> 2);
  localparam logic [REG_W-1:0] R_STATUS = REG_W'(DMA_STATUS >> 2);

  dma_desc_t                      desc_r           [DMA_CHANNELS];
  logic      [  DMA_CHANNELS-1:0] done_r;
  logic      [  DMA_CHANNELS-1:0] error_r;
  logic      [               2:0] cause_r          [DMA_CHANNELS];
  logic                           done_event_r;
  logic                           error_event_r;

  // Decoded accesses
  logic                           csr_in_window;
  logic                           csr_rd_in_window;
  logic      [APB_WIN_ADDR_W-3:0] csr_word;
  logic      [APB_WIN_ADDR_W-3:0] csr_rd_word;
  logic      [APB_WIN_ADDR_W-3:0] apb_word;
  logic                           apb_write;
  logic      [        WORD_W-1:0] apb_mask;
  logic      [        WORD_W-1:0] view             [DMA_CHANNELS] [REGS];
  logic      [        WORD_W-1:0] summary;

  // ===========================================================================
  // Decode
  // ===========================================================================

  // Word offsets, bits [9:2] of the byte offset
  function automatic logic in_channel(logic [APB_WIN_ADDR_W-3:0] word, logic [DMA_CH_W-1:0] ch,
                                      logic [REG_W-1:0] index);
    return !word[7] && word[6:4] == ch && word[3:0] == index;
  endfunction

  function automatic logic word_valid(logic [APB_WIN_ADDR_W-3:0] word);
    return (!word[7] && word[3:0] < REG_W'(REGS)) || word == DMA_SUMMARY[APB_WIN_ADDR_W-1:2];
  endfunction

  assign csr_in_window    = i_csr_wr.addr[11:8] == CSR_DMA_BASE[11:8];
  assign csr_rd_in_window = i_csr_rd_addr[11:8] == CSR_DMA_BASE[11:8];
  assign csr_word         = i_csr_wr.addr[7:0];
  assign csr_rd_word      = i_csr_rd_addr[7:0];
  assign apb_word         = i_apb_req.addr[APB_WIN_ADDR_W-1:2];
  assign apb_write        = i_apb_req.sel && i_apb_req.write;

  always_comb begin
    for (int b = 0; b < 4; b++) apb_mask[8*b+:8] = {8{i_apb_req.strb[b]}};
  end

  // ===========================================================================
  // Register views
  // ===========================================================================

  always_comb begin
    for (int ch = 0; ch < DMA_CHANNELS; ch++) begin
      for (int index = 0; index < REGS; index++) view[ch][index] = '0;
      view[ch][R_SRC]                         = desc_r[ch].src;
      view[ch][R_DST]                         = desc_r[ch].dst;
      view[ch][R_ACNT][15:0]                  = desc_r[ch].acnt;
      view[ch][R_BCNT][15:0]                  = desc_r[ch].bcnt;
      view[ch][R_CCNT][15:0]                  = desc_r[ch].ccnt;
      view[ch][R_SRC_BSTRIDE]                 = desc_r[ch].src_bstride;
      view[ch][R_DST_BSTRIDE]                 = desc_r[ch].dst_bstride;
      view[ch][R_SRC_CSTRIDE]                 = desc_r[ch].src_cstride;
      view[ch][R_DST_CSTRIDE]                 = desc_r[ch].dst_cstride;
      view[ch][R_CFG][DMA_CFG_SRC_EP+:2]      = desc_r[ch].src_ep;
      view[ch][R_CFG][DMA_CFG_DST_EP+:2]      = desc_r[ch].dst_ep;
      view[ch][R_CFG][DMA_CFG_DONE_IE]        = desc_r[ch].done_ie;
      view[ch][R_CFG][DMA_CFG_ERR_IE]         = desc_r[ch].err_ie;
      view[ch][R_CTRL][DMA_CTRL_START]        = i_busy[ch];
      view[ch][R_STATUS][DMA_STATUS_BUSY]     = i_busy[ch];
      view[ch][R_STATUS][DMA_STATUS_DONE]     = done_r[ch];
      view[ch][R_STATUS][DMA_STATUS_ERROR]    = error_r[ch];
      view[ch][R_STATUS][DMA_STATUS_CAUSE+:3] = cause_r[ch];
    end
    summary        = '0;
    summary[7:0]   = i_busy;
    summary[15:8]  = done_r;
    summary[23:16] = error_r;
  end


  // ===========================================================================
  // Reads
  // ===========================================================================

  // A csrr in the commit cycle of a csrw to the same register sees that
  // write alone, as the core CSRs do. The written value or the cleared bits
  // are chosen from the write port beside the read multiplexer, so that only
  // a final select and mask follow it.
  logic                csr_same_word;
  logic [DMA_CH_W-1:0] csr_wr_ch;
  logic                csr_fwd_valid;
  logic [  WORD_W-1:0] csr_fwd;
  logic [  WORD_W-1:0] csr_keep;
  logic [  WORD_W-1:0] csr_rd_view;

  assign csr_same_word = i_csr_wr.valid && csr_in_window && csr_rd_in_window &&
      csr_word == csr_rd_word && !csr_word[7];
  assign csr_wr_ch = csr_word[6:4];

  always_comb begin
    csr_fwd_valid = 1'b0;
    csr_fwd       = '0;
    csr_keep      = '1;
    if (csr_same_word) begin
      case (csr_word[3:0])
        R_SRC, R_DST, R_SRC_BSTRIDE, R_DST_BSTRIDE, R_SRC_CSTRIDE, R_DST_CSTRIDE: begin
          csr_fwd_valid = !i_busy[csr_wr_ch];
          csr_fwd       = i_csr_wr.data;
        end
        R_ACNT, R_BCNT, R_CCNT: begin
          csr_fwd_valid = !i_busy[csr_wr_ch];
          csr_fwd[15:0] = i_csr_wr.data[15:0];
        end
        R_CFG: begin
          csr_fwd_valid              = !i_busy[csr_wr_ch];
          csr_fwd[DMA_CFG_SRC_EP+:2] = i_csr_wr.data[DMA_CFG_SRC_EP+:2];
          csr_fwd[DMA_CFG_DST_EP+:2] = i_csr_wr.data[DMA_CFG_DST_EP+:2];
          csr_fwd[DMA_CFG_DONE_IE]   = i_csr_wr.data[DMA_CFG_DONE_IE];
          csr_fwd[DMA_CFG_ERR_IE]    = i_csr_wr.data[DMA_CFG_ERR_IE];
        end
        R_CTRL: begin
          csr_fwd_valid           = i_csr_wr.data[DMA_CTRL_START];
          csr_fwd[DMA_CTRL_START] = 1'b1;
        end
        R_STATUS: begin
          csr_keep[DMA_STATUS_DONE]     = !i_csr_wr.data[DMA_STATUS_DONE];
          csr_keep[DMA_STATUS_ERROR]    = !i_csr_wr.data[DMA_STATUS_ERROR];
          csr_keep[DMA_STATUS_CAUSE+:3] = {3{!i_csr_wr.data[DMA_STATUS_ERROR]}};
        end
        default: ;
      endcase
    end
  end

  assign o_csr_rd_data = csr_fwd_valid ? csr_fwd : (csr_rd_view & csr_keep);

  always_comb begin
    csr_rd_view      = '0;
    o_apb_rsp        = '0;
    o_apb_rsp.slverr = i_apb_req.sel && !word_valid(apb_word);
    for (int ch = 0; ch < DMA_CHANNELS; ch++) begin
      for (int index = 0; index < REGS; index++) begin
        if (csr_rd_in_window && in_channel(csr_rd_word, DMA_CH_W'(ch), REG_W'(index))) begin
          csr_rd_view = view[ch][index];
        end
        if (i_apb_req.sel && !i_apb_req.write && in_channel(
                apb_word, DMA_CH_W'(ch), REG_W'(index)
            )) begin
          o_apb_rsp.rdata = view[ch][index];
        end
      end
    end
    if (csr_rd_in_window && csr_rd_word == DMA_SUMMARY[APB_WIN_ADDR_W-1:2]) begin
      csr_rd_view = summary;
    end
    if (i_apb_req.sel && !i_apb_req.write && apb_word == DMA_SUMMARY[APB_WIN_ADDR_W-1:2]) begin
      o_apb_rsp.rdata = summary;
    end
  end

  // ===========================================================================
  // Writes
  // ===========================================================================

  // A csrw and an APB write to one register in one cycle: the csrw is kept
  // and the APB write is lost. Writes to different registers both land.
  logic              wr_hit  [DMA_CHANNELS][REGS];
  logic [WORD_W-1:0] wr_value[DMA_CHANNELS][REGS];
  logic [WORD_W-1:0] wr_bits [DMA_CHANNELS][REGS];

  always_comb begin
    for (int ch = 0; ch < DMA_CHANNELS; ch++) begin
      for (int index = 0; index < REGS; index++) begin
        logic csr_hit;
        logic apb_hit;
        csr_hit = i_csr_wr.valid && csr_in_window &&
            in_channel(csr_word, DMA_CH_W'(ch), REG_W'(index));
        apb_hit = apb_write && in_channel(apb_word, DMA_CH_W'(ch), REG_W'(index));
        wr_hit[ch][index] = csr_hit || apb_hit;
        if (csr_hit) begin
          wr_value[ch][index] = i_csr_wr.data;
          wr_bits[ch][index]  = i_csr_wr.data;
        end else begin
          wr_value[ch][index] = (view[ch][index] & ~apb_mask) | (i_apb_req.wdata & apb_mask);
          wr_bits[ch][index]  = i_apb_req.wdata & apb_mask;
        end
      end
    end
  end

  // Descriptor, ignored while the channel runs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ch = 0; ch < DMA_CHANNELS; ch++) desc_r[ch] <= '0;
    end else begin
      for (int ch = 0; ch < DMA_CHANNELS; ch++) begin
        if (!i_busy[ch]) begin
          if (wr_hit[ch][R_SRC]) desc_r[ch].src <= wr_value[ch][R_SRC];
          if (wr_hit[ch][R_DST]) desc_r[ch].dst <= wr_value[ch][R_DST];
          if (wr_hit[ch][R_ACNT]) desc_r[ch].acnt <= wr_value[ch][R_ACNT][15:0];
          if (wr_hit[ch][R_BCNT]) desc_r[ch].bcnt <= wr_value[ch][R_BCNT][15:0];
          if (wr_hit[ch][R_CCNT]) desc_r[ch].ccnt <= wr_value[ch][R_CCNT][15:0];
          if (wr_hit[ch][R_SRC_BSTRIDE]) begin
            desc_r[ch].src_bstride <= wr_value[ch][R_SRC_BSTRIDE];
          end
          if (wr_hit[ch][R_DST_BSTRIDE]) begin
            desc_r[ch].dst_bstride <= wr_value[ch][R_DST_BSTRIDE];
          end
          if (wr_hit[ch][R_SRC_CSTRIDE]) begin
            desc_r[ch].src_cstride <= wr_value[ch][R_SRC_CSTRIDE];
          end
          if (wr_hit[ch][R_DST_CSTRIDE]) begin
            desc_r[ch].dst_cstride <= wr_value[ch][R_DST_CSTRIDE];
          end
          if (wr_hit[ch][R_CFG]) begin
            desc_r[ch].src_ep  <= wr_value[ch][R_CFG][DMA_CFG_SRC_EP+:2];
            desc_r[ch].dst_ep  <= wr_value[ch][R_CFG][DMA_CFG_DST_EP+:2];
            desc_r[ch].done_ie <= wr_value[ch][R_CFG][DMA_CFG_DONE_IE];
            desc_r[ch].err_ie  <= wr_value[ch][R_CFG][DMA_CFG_ERR_IE];
          end
        end
      end
    end
  end

  // Start and stop
  always_comb begin
    for (int ch = 0; ch < DMA_CHANNELS; ch++) begin
      o_start[ch] = wr_hit[ch][R_CTRL] && wr_bits[ch][R_CTRL][DMA_CTRL_START] && !i_busy[ch];
      o_stop[ch]  = wr_hit[ch][R_CTRL] && wr_bits[ch][R_CTRL][DMA_CTRL_STOP] && i_busy[ch];
    end
  end

  // Status. A finish in the cycle of a clearing write keeps its flags.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r        <= '0;
      error_r       <= '0;
      done_event_r  <= 1'b0;
      error_event_r <= 1'b0;
      for (int ch = 0; ch < DMA_CHANNELS; ch++) cause_r[ch] <= DMA_CAUSE_NONE;
    end else begin
      done_event_r  <= 1'b0;
      error_event_r <= 1'b0;
      for (int ch = 0; ch < DMA_CHANNELS; ch++) begin
        if (o_start[ch]) begin
          done_r[ch]  <= 1'b0;
          error_r[ch] <= 1'b0;
          cause_r[ch] <= DMA_CAUSE_NONE;
        end else if (i_finish[ch]) begin
          done_r[ch]  <= !i_finish_error[ch];
          error_r[ch] <= i_finish_error[ch];
          cause_r[ch] <= i_finish_cause[ch];
        end else if (wr_hit[ch][R_STATUS]) begin
          if (wr_bits[ch][R_STATUS][DMA_STATUS_DONE]) done_r[ch] <= 1'b0;
          if (wr_bits[ch][R_STATUS][DMA_STATUS_ERROR]) begin
            error_r[ch] <= 1'b0;
            cause_r[ch] <= DMA_CAUSE_NONE;
          end
        end
        if (i_finish[ch] && !i_finish_error[ch] && desc_r[ch].done_ie) done_event_r <= 1'b1;
        if (i_finish[ch] && i_finish_error[ch] && desc_r[ch].err_ie) error_event_r <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int ch = 0; ch < DMA_CHANNELS; ch++) o_desc[ch] = desc_r[ch];
  end

  assign o_done_event  = done_event_r;
  assign o_error_event = error_event_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_finish_only_when_busy :
  assert property (i_finish == (i_finish & i_busy));

  a_no_start_and_finish :
  assert property ((o_start & i_finish) == '0);

endmodule

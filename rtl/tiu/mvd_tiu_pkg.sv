// -----------------------------------------------------------------------------
// mvd_tiu_pkg.sv
// Register window types of the interrupt and trigger unit
// -----------------------------------------------------------------------------

package mvd_tiu_pkg;
  import mvd_pkg::*;

  // ===========================================================================
  // Window words
  // ===========================================================================

  localparam int TIU_WORDS = 64;
  localparam int TIU_WORD_W = 6;

  typedef logic [TIU_WORD_W-1:0] tiu_word_t;

  function automatic tiu_word_t word_of(logic [APB_ADDR_W-1:0] offset);
    return TIU_WORD_W'((offset - APB_IRQ_BASE) >> 2);
  endfunction

  localparam tiu_word_t W_IRQ_PENDING = word_of(APB_IRQ_PENDING);
  localparam tiu_word_t W_IRQ_ENABLE = word_of(APB_IRQ_ENABLE);
  localparam tiu_word_t W_IRQ_SET = word_of(APB_IRQ_SET);
  localparam tiu_word_t W_IRQ_NEXT = word_of(APB_IRQ_NEXT);
  localparam tiu_word_t W_IRQ_OUT_EN = word_of(APB_IRQ_OUT_EN);
  localparam tiu_word_t W_IRQ_LINES = word_of(APB_IRQ_LINES);
  localparam tiu_word_t W_TRIG_ARMED = word_of(APB_TRIG_ARMED);
  localparam tiu_word_t W_TRIG_ARM = word_of(APB_TRIG_ARM);
  localparam tiu_word_t W_TRIG_DISARM = word_of(APB_TRIG_DISARM);
  localparam tiu_word_t W_TRIG_LATE = word_of(APB_TRIG_LATE);
  localparam tiu_word_t W_TRIG_TIME_LO = word_of(APB_TRIG_TIME_LO);
  localparam tiu_word_t W_TRIG_TIME_HI = word_of(APB_TRIG_TIME_HI);
  localparam tiu_word_t W_TRIG_DESC = word_of(APB_TRIG_DESC);
  localparam tiu_word_t W_TRIG_LATE_LO = word_of(APB_TRIG_LATE_LO);
  localparam tiu_word_t W_TRIG_LATE_HI = word_of(APB_TRIG_LATE_HI);

  localparam int TRIG_STRIDE_WORDS = APB_TRIG_STRIDE / 4;
  localparam int TRIG_LATE_STRIDE_WORDS = APB_TRIG_LATE_STRIDE / 4;

  // Lines that also drive o_irq
  localparam logic [IRQ_LINES-1:0] IRQ_OUT_LINES = 32'hE000_0000;

  // One register write of the core or of the APB host. The mask holds the
  // byte strobes expanded to bits.
  typedef struct packed {
    logic        valid;
    tiu_word_t   word;
    logic [31:0] data;
    logic [31:0] mask;
  } tiu_wr_t;

  function automatic logic write_hit(tiu_wr_t wr, tiu_word_t word);
    return wr.valid && wr.word == word;
  endfunction

  // Bits that a write sets to one, for the write-one registers
  function automatic logic [31:0] ones_written(tiu_wr_t wr, tiu_word_t word);
    return write_hit(wr, word) ? (wr.data & wr.mask) : '0;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_value, tiu_wr_t wr);
    return (old_value & ~wr.mask) | (wr.data & wr.mask);
  endfunction

endpackage

// -----------------------------------------------------------------------------
// mvd_trace_pkg.sv
// Trace taps, packet codes and payload layouts
// -----------------------------------------------------------------------------

package mvd_trace_pkg;
  import mvd_pkg::*;

  // ===========================================================================
  // Taps of the front end and the sequencer
  // ===========================================================================

  // Active in bit 0, as in the SYNC payload
  typedef struct packed {
    pc_t  stop;
    pc_t  start;
    logic active;
  } trc_loop_state_t;

  // End evaluation of the packet issued in the cycle, and the loop state
  // before that cycle
  typedef struct packed {
    logic            inner_hit;
    logic            inner_back;
    logic            outer_hit;
    logic            outer_back;
    trc_loop_state_t inner;
    trc_loop_state_t outer;
  } trc_loop_t;

  // CTL operation of the issued SU packet
  typedef struct packed {
    logic atom_valid;
    logic atom;
    logic jr_taken;
    logic rti_taken;
    pc_t  target;
  } trc_ctl_t;

  typedef struct packed {
    logic   claim;
    logic   trigger;
    kdesc_t claim_kernel;
    logic   drop;
    logic   running;
    logic   suspended;
    kdesc_t kernel;
    pc_t    next_pc;
  } trc_kernel_t;

  typedef struct packed {
    trc_kernel_t kernel;
    trc_loop_t   loops;
  } trc_seq_t;

  // ===========================================================================
  // Registers
  // ===========================================================================

  localparam int TRC_CTRL_EN = 0;
  localparam int TRC_CTRL_SU_EN = 1;
  localparam int TRC_CTRL_K_EN = 2;
  localparam int TRC_CTRL_TS_EN = 3;
  localparam int TRC_STATUS_EMPTY = 16;
  localparam int TRC_STATUS_OVERFLOW = 17;
  localparam int TRC_SYNC_W = 16;
  localparam int TRC_OVF_COUNT_W = 16;
  localparam logic [TRC_SYNC_W-1:0] TRC_SYNC_RESET = 16'h0400;
  localparam logic [ATB_ID_W-1:0] TRC_ATID_RESET = 7'h01;

  // ===========================================================================
  // FIFO and cycle vector
  // ===========================================================================

  localparam int FIFO_BYTES = 256;
  localparam int FIFO_COUNT_W = 9;
  localparam int CYCLE_BYTES = 64;
  localparam int CYCLE_LEN_W = 7;
  localparam int RECOVER_FREE = FIFO_BYTES / 2;
  localparam int ATB_BYTES = ATB_DATA_W / 8;

  // ===========================================================================
  // Packets
  // ===========================================================================

  localparam logic [7:0] HDR_RUN_SU = 8'h01;
  localparam logic [7:0] HDR_RUN_K = 8'h02;
  localparam logic [7:0] HDR_VALUE = 8'h03;
  localparam logic [7:0] HDR_KSTART = 8'h04;
  localparam logic [7:0] HDR_KDROP = 8'h05;
  localparam logic [7:0] HDR_RETURN = 8'h06;
  localparam logic [7:0] HDR_ENTRY = 8'h07;
  localparam logic [7:0] HDR_HALT = 8'h08;
  localparam logic [7:0] HDR_RESUME = 8'h09;
  localparam logic [7:0] HDR_SYNC = 8'h0A;
  localparam logic [7:0] HDR_TS = 8'h0B;
  localparam logic [7:0] HDR_OVERFLOW = 8'h0C;
  localparam logic [7:0] HDR_END = 8'h0D;
  localparam logic [7:0] HDR_FLUSH = 8'h0E;
  localparam logic [1:0] HDR_ADDR = 2'b01;

  localparam int ATOMS_PER_BYTE = 5;
  localparam int RUN_W = 8;
  localparam int RUN_MAX = 255;
  localparam int SU_POS_W = 12;
  localparam int K_POS_W = 8;
  localparam int DROP_W = 3;
  localparam int CANCEL_CYCLES = 5;
  localparam int SU_POS_SYNC = 2048;
  localparam int ADDR_SHORT_W = 5;
  localparam int VALUE_DATA_W = 17;

  localparam int LEN_ATOMS = 2;
  localparam int LEN_VALUE = 5;
  localparam int LEN_KSTART = 4;
  localparam int LEN_KDROP = 1;
  localparam int LEN_RETURN = 8;
  localparam int LEN_ENTRY = 12;
  localparam int LEN_HALT = 7;
  localparam int LEN_RESUME = 4;
  localparam int LEN_SYNC = 29;
  localparam int LEN_TS = 5;
  localparam int LEN_OVERFLOW = 1;
  localparam int LEN_END = 4;
  localparam int LEN_FLUSH = 4;

  // Payloads, bit 0 first after the header
  typedef struct packed {
    logic [VALUE_DATA_W-1:0] data;
    logic [SU_POS_W-1:0]     pos;
    logic [2:0]              index;
  } value_t;

  typedef struct packed {
    logic [4:0] zero;
    kdesc_t     kernel;
    logic       trigger;
  } kstart_t;

  typedef struct packed {
    logic [5:0]         zero;
    logic [K_POS_W-1:0] k_pos;
    logic [ESEQ_W-1:0]  eseq;
    logic               mode;
    pc_t                target;
  } return_t;

  typedef struct packed {
    logic [1:0]          zero;
    pc_t                 handler;
    logic [ESEQ_W-1:0]   eseq;
    pc_t                 epc;
    logic [DROP_W-1:0]   k_drop;
    logic [K_POS_W-1:0]  k_pos;
    logic [DROP_W-1:0]   su_drop;
    logic [SU_POS_W-1:0] su_pos;
    logic                entered;
    logic                precise;
    logic [4:0]          code;
    logic                irq;
  } entry_t;

  typedef struct packed {
    logic [4:0]          zero;
    pc_t                 k_next;
    logic                k_run;
    pc_t                 su_next;
    logic [K_POS_W-1:0]  k_pos;
    logic [SU_POS_W-1:0] su_pos;
  } halt_t;

  typedef struct packed {
    logic [0:0] zero;
    pc_t        k_next;
    logic       k_run;
    pc_t        start;
  } resume_t;

  typedef struct packed {
    logic [1:0]            zero;
    logic                  k_on;
    logic                  su_on;
    logic [K_POS_W-1:0]    k_pos;
    logic [SU_POS_W-1:0]   su_pos;
    logic [SYS_TIME_W-1:0] time_now;
    trc_loop_state_t       slp1;
    trc_loop_state_t       slp0;
    kdesc_t                kernel;
    pc_t                   k_next;
    logic                  k_suspended;
    logic                  k_valid;
    trc_loop_state_t       lp1;
    trc_loop_state_t       lp0;
    logic                  handler;
    logic                  mode;
    pc_t                   su_next;
  } sync_t;

  typedef struct packed {
    logic [3:0]          zero;
    logic [K_POS_W-1:0]  k_pos;
    logic [SU_POS_W-1:0] su_pos;
  } end_t;

  // ===========================================================================
  // Events of one cycle, as captured
  // ===========================================================================

  typedef struct packed {
    logic                    su_issue;
    logic                    k_issue;
    trc_ctl_t                ctl;
    trc_loop_t               su_loop;
    trc_seq_t                seq;
    logic                    value_valid;
    logic [2:0]              value_index;
    logic [VALUE_DATA_W-1:0] value_data;
    logic                    entry_valid;
    logic                    entry_irq;
    logic [4:0]              entry_code;
    logic                    entry_precise;
    logic                    entry_entered;
    pc_t                     entry_epc;
    logic [ESEQ_W-1:0]       entry_eseq;
    pc_t                     entry_handler;
    logic                    halt_valid;
    pc_t                     halt_pc;
    logic                    resume_valid;
    pc_t                     resume_pc;
    pc_t                     su_next;
    logic                    mode;
    logic                    handler;
    logic                    estatus_mode;
    logic [ESEQ_W-1:0]       eseq;
    logic [SYS_TIME_W-1:0]   time_now;
    logic                    flush;
  } trc_events_t;

  // ===========================================================================
  // Packet slots of one cycle, in stream order
  // ===========================================================================

  localparam int TRC_SLOTS = 18;
  localparam int SLOT_LEN_W = 5;

  localparam int S_SU_CLOSE1 = 0;
  localparam int S_K_CLOSE1 = 1;
  localparam int S_OVERFLOW = 2;
  localparam int S_SYNC = 3;
  localparam int S_VALUE = 4;
  localparam int S_KSTART = 5;
  localparam int S_SU_ATOMS = 6;
  localparam int S_K_ATOMS = 7;
  localparam int S_SU_CLOSE2 = 8;
  localparam int S_K_CLOSE2 = 9;
  localparam int S_TARGET = 10;
  localparam int S_KDROP = 11;
  localparam int S_ENTRY = 12;
  localparam int S_HALT = 13;
  localparam int S_RESUME = 14;
  localparam int S_TS = 15;
  localparam int S_FLUSH = 16;
  localparam int S_END = 17;

  // Widest packet of each slot, in bytes
  localparam int SLOT_BYTES[TRC_SLOTS] = '{
      LEN_ATOMS,
      LEN_ATOMS,
      LEN_OVERFLOW,
      LEN_SYNC,
      LEN_VALUE,
      LEN_KSTART,
      LEN_ATOMS,
      LEN_ATOMS,
      LEN_ATOMS,
      LEN_ATOMS,
      LEN_RETURN,
      LEN_KDROP,
      LEN_ENTRY,
      LEN_HALT,
      LEN_RESUME,
      LEN_TS,
      LEN_FLUSH,
      LEN_END
  };

  function automatic int slot_base(int slot);
    int result = 0;
    for (int k = 0; k < slot; k++) result += SLOT_BYTES[k];
    return result;
  endfunction

  localparam int SLOT_TOTAL = slot_base(TRC_SLOTS);

  typedef logic [SLOT_LEN_W-1:0] slot_len_t;

endpackage

// -----------------------------------------------------------------------------
// mvd_top.sv
// Meilen-VDSP core top level
// -----------------------------------------------------------------------------

module mvd_top
  import mvd_pkg::*;
  import mvd_trace_pkg::*;
#(
    parameter int LANES = 16
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic [63:0] i_sys_time,
    input  logic [31:0] i_irq,
    output logic        o_halted,
    output logic        o_irq,

    // APB4 subordinate
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [          31:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [          31:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // AXI4 subordinate
    input  logic [  AXI_S_ID_W-1:0] i_s_awid,
    input  logic [  AXI_ADDR_W-1:0] i_s_awaddr,
    input  logic [             7:0] i_s_awlen,
    input  logic [             2:0] i_s_awsize,
    input  logic [             1:0] i_s_awburst,
    input  logic                    i_s_awvalid,
    output logic                    o_s_awready,
    input  logic [AXI_S_DATA_W-1:0] i_s_wdata,
    input  logic [             7:0] i_s_wstrb,
    input  logic                    i_s_wlast,
    input  logic                    i_s_wvalid,
    output logic                    o_s_wready,
    output logic [  AXI_S_ID_W-1:0] o_s_bid,
    output logic [             1:0] o_s_bresp,
    output logic                    o_s_bvalid,
    input  logic                    i_s_bready,
    input  logic [  AXI_S_ID_W-1:0] i_s_arid,
    input  logic [  AXI_ADDR_W-1:0] i_s_araddr,
    input  logic [             7:0] i_s_arlen,
    input  logic [             2:0] i_s_arsize,
    input  logic [             1:0] i_s_arburst,
    input  logic                    i_s_arvalid,
    output logic                    o_s_arready,
    output logic [  AXI_S_ID_W-1:0] o_s_rid,
    output logic [AXI_S_DATA_W-1:0] o_s_rdata,
    output logic [             1:0] o_s_rresp,
    output logic                    o_s_rlast,
    output logic                    o_s_rvalid,
    input  logic                    i_s_rready,

    // AXI4 manager
    output logic [    AXI_M_ID_W-1:0] o_m_awid,
    output logic [    AXI_ADDR_W-1:0] o_m_awaddr,
    output logic [               7:0] o_m_awlen,
    output logic [               2:0] o_m_awsize,
    output logic [               1:0] o_m_awburst,
    output logic                      o_m_awvalid,
    input  logic                      i_m_awready,
    output logic [  AXI_M_DATA_W-1:0] o_m_wdata,
    output logic [AXI_M_DATA_W/8-1:0] o_m_wstrb,
    output logic                      o_m_wlast,
    output logic                      o_m_wvalid,
    input  logic                      i_m_wready,
    input  logic [    AXI_M_ID_W-1:0] i_m_bid,
    input  logic [               1:0] i_m_bresp,
    input  logic                      i_m_bvalid,
    output logic                      o_m_bready,
    output logic [    AXI_M_ID_W-1:0] o_m_arid,
    output logic [    AXI_ADDR_W-1:0] o_m_araddr,
    output logic [               7:0] o_m_arlen,
    output logic [               2:0] o_m_arsize,
    output logic [               1:0] o_m_arburst,
    output logic                      o_m_arvalid,
    input  logic                      i_m_arready,
    input  logic [    AXI_M_ID_W-1:0] i_m_rid,
    input  logic [  AXI_M_DATA_W-1:0] i_m_rdata,
    input  logic [               1:0] i_m_rresp,
    input  logic                      i_m_rlast,
    input  logic                      i_m_rvalid,
    output logic                      o_m_rready,

    // ATB trace manager. The defaults serve a build that leaves the trace
    // sink unconnected.
    output logic [ ATB_DATA_W-1:0] o_atdata,
    output logic [ATB_BYTES_W-1:0] o_atbytes,
    output logic [   ATB_ID_W-1:0] o_atid,
    output logic                   o_atvalid,
    input  logic                   i_atready,
    input  logic                   i_afvalid,
    output logic                   o_afready
);

  localparam int LANE_BYTES = LANES * 4;
  localparam int VLEN_W = LANES * WORD_W;

  // ===========================================================================
  // Trace nets
  // ===========================================================================

  // Read by the testbench through hierarchical names. Keep holds them through
  // synthesis for the netlist simulation.
  /* verilator lint_off UNUSEDSIGNAL */
  (* keep *)trace_issue_t                    trace_issue        [              2];
  (* keep *)trace_srf_t                      trace_srf          [TRACE_SRF_PORTS];
  (* keep *)trace_pred_t                     trace_pred         [              2];
  (* keep *)trace_dmem_t                     trace_dmem;
  (* keep *)trace_vrf_t                      trace_vrf          [TRACE_VRF_PORTS];
  (* keep *)trace_vpred_t                    trace_vpred        [              2];
  (* keep *)trace_acc_t                      trace_acc          [              2];
  (* keep *)trace_vmem_t                     trace_vmem         [              2];
  (* keep *)trace_csr_t                      trace_csr          [TRACE_CSR_PORTS];
  (* keep *)trace_trap_t                     trace_trap;
  (* keep *)trace_mmrf_t                     trace_mmrf;
  (* keep *)trace_csr_t                      trace_csr_sc_v1;
  (* keep *)trace_tmem_t                     trace_tmem         [              2];

  // Taps of the trace encoder
  trc_ctl_t                        trace_ctl;
  trc_loop_t                       trace_su_loop;
  trc_seq_t                        trace_seq;

  // ===========================================================================
  // Nets between units
  // ===========================================================================

  // Fetch and dispatch
  logic                            di_valid;
  pc_t                             di_pc;
  logic         [    PACKET_W-1:0] di_packet;
  pc_t                             di_next_pc;
  pc_t                             next_pc;
  logic                            issue;
  logic                            branch_valid;
  pc_t                             branch_pc;
  logic                            halt_stop;
  logic                            setup_valid;
  logic                            setup_lid;
  pc_t                             setup_start;
  pc_t                             setup_end;
  logic         [LOOP_COUNT_W-1:0] setup_count;

  // Trap control
  logic                            block;
  pc_t                             epc;
  logic                            kill;
  logic                            dec_trap_valid;
  trap_cause_e                     dec_trap_cause;
  logic                            rti_commit;
  logic                            fetch_start;
  logic                            fetch_stop;
  logic                            entry_valid;
  pc_t                             entry_pc;
  logic                            restore;
  trap_report_t                    trap_su;
  trap_report_t                    trap_vmem;

  // Scalar unit
  logic                            su_valid;
  pc_t                             su_pc;
  slot_word_t                      su_s0;
  slot_word_t                      su_s1;
  slot_word_t                      su_sls;
  logic                            ctl_wr_valid;
  logic         [  SREG_IDX_W-1:0] ctl_wr_idx;
  logic         [      WORD_W-1:0] ctl_wr_data;
  logic         [  SREG_IDX_W-1:0] rd_idx             [              4];
  logic         [      WORD_W-1:0] rd_data            [              4];
  logic         [  PRED_COUNT-1:0] pred;
  logic                            v2s_valid          [              2];
  logic         [  SREG_IDX_W-1:0] v2s_idx            [              2];
  logic         [      WORD_W-1:0] v2s_data           [              2];

  // Vector side
  vec_issue_t                      vec_issue;
  vec_issue_t                      vec;
  logic         [    VA_COUNT-1:0] va_half;
  logic         [      VLEN_W-1:0] st_data            [              2];
  logic         [  LANE_BYTES-1:0] st_mask            [              2];
  logic                            ld_valid           [              2];
  logic         [  VREG_IDX_W-1:0] ld_vd              [              2];
  logic         [  LANE_BYTES-1:0] ld_mask            [              2];
  logic         [      VLEN_W-1:0] ld_data            [              2];
  logic                            ld_mmrf            [              2];
  logic         [      VLEN_W-1:0] lane_src           [              2];
  logic         [  LANE_BYTES-1:0] lane_src_mask      [              2];
  logic         [      VLEN_W-1:0] lane_src_b         [              2];

  // MMRF and shuffle unit
  mcfg_e                           mcfg;
  logic                            mmrf_res_valid     [              2];
  logic         [      VLEN_W-1:0] mmrf_res_data      [              2];
  logic         [      VLEN_W-1:0] mmrf_st_data       [              2];
  logic                            shuf_res_valid     [              2];
  logic         [      VLEN_W-1:0] shuf_res_data      [              2];

  // CSR bus
  csr_addr_t                       csr_rd_addr;
  logic         [      WORD_W-1:0] csr_rd_data_fetch;
  logic         [      WORD_W-1:0] csr_rd_data_core;
  logic         [      WORD_W-1:0] csr_rd_data_lane;
  logic         [      WORD_W-1:0] csr_rd_data_vmem;
  logic         [      WORD_W-1:0] csr_rd_data_mmrf;
  logic         [      WORD_W-1:0] csr_rd_data_tiu;
  logic         [      WORD_W-1:0] csr_rd_data_dma;
  csr_wr_t                         csr_wr_spec;
  csr_wr_t                         csr_wr;

  // Control
  logic                            run_req;
  logic                            halt_req;
  logic                            trap_halt;
  pc_t                             start_pc;
  logic                            running;
  logic                            halt_pc_valid;
  pc_t                             halt_pc;
  logic                            trap_valid;
  logic         [TRAP_CAUSE_W-1:0] trap_cause;
  pc_t                             trap_pc;
  logic         [      WORD_W-1:0] trap_tval;
  logic         [            63:0] parity_inject;

  // Coupling control
  logic                            di_clean;
  logic                            op_start_l;
  logic                            op_wait;
  logic                            op_vrel;
  logic                            op_ibpf;
  logic                            op_rti;
  kdesc_t                          di_kernel;
  logic         [             1:0] di_pushes;
  logic         [             2:0] di_pops;
  logic                            cpl_hold;
  logic                            bcq_short;
  logic                            coupling_trap;
  logic                            overwrite_trap;
  logic                            handler_trap;
  logic         [      WORD_W-1:0] bcq_word           [ BCQ_HEAD_WORDS];
  logic         [  SREG_IDX_W-1:0] seq_rd_idx         [              2];
  logic         [      WORD_W-1:0] seq_rd_data        [              2];
  logic                            seq_dec_trap_valid;
  trap_cause_e                     seq_dec_trap_cause;
  logic                            seq_suspended;
  logic                            seq_change;
  logic         [      ESEQ_W-1:0] eseq_now;
  logic         [      ESEQ_W-1:0] eseq;
  logic                            estatus_mode;
  logic                            flush;
  logic                            suspend;
  logic                            handler;
  vec_issue_t                      seq_vec;
  csr_wr_t                         bpop_wr_spec;
  csr_wr_t                         bpop_wr;
  csr_wr_t                         vmem_csr_wr_spec;
  csr_wr_t                         vmem_csr_wr;
  logic         [      WORD_W-1:0] csr_rd_data_couple;
  logic         [ HOLD_CAUSES-1:0] couple_hold_cause;
  logic                            pf_valid;
  pc_t                             pf_pc;
  logic                            pf_grant;
  logic                            pf_rvalid;
  logic         [    PACKET_W-1:0] pf_rdata;

  // Memory ports of the AXI subordinate
  imem_req_t                       imem_axi_req;
  logic                            imem_axi_grant;
  logic                            imem_axi_rvalid;
  logic         [    PACKET_W-1:0] imem_axi_rdata;
  dmem_req_t                       dmem_axi_req;
  logic                            dmem_axi_grant;
  logic                            dmem_axi_rvalid;
  logic         [ DMEM_LINE_W-1:0] dmem_rdata;
  vmem_req_t                       vmem_axi_req;
  logic                            vmem_axi_grant;
  logic                            vmem_axi_rvalid;
  logic         [           511:0] vmem_rdata;
  logic         [            63:0] vmem_rerror;
  tmem_req_t                       tmem_axi_req;

  // Units not built yet, tied in the last section
  dmem_req_t                       dmem_dma_req       [              2];
  vmem_req_t                       vmem_dma_req;
  logic         [             1:0] dmem_dma_grant;
  logic                            dmem_dma_rvalid;
  logic                            vmem_dma_grant;
  logic                            vmem_dma_rvalid;
  logic                            irq_req;
  logic         [TRAP_CAUSE_W-1:0] irq_line;
  logic                            irq_ack;
  logic                            core_mode;
  logic                            seq_busy;
  logic                            bpush_valid;
  logic         [      WORD_W-1:0] bpush_data;
  logic                            tmem_axi_grant;
  logic                            tmem_axi_rvalid;
  logic         [  TEMPLATE_W-1:0] tmem_axi_rdata;
  trig_cmd_t                       trig_cmd;
  trig_req_t                       trig_req;
  trig_rsp_t                       trig_rsp;
  logic                            trig_armed;
  trig_req_t                       trig_prefetch;
  logic         [TRAP_CAUSE_W-1:0] irq_ack_line;
  logic                            dma_done_event;
  logic                            dma_error_event;
  apb_win_req_t                    dma_apb_req;
  apb_win_rsp_t                    dma_apb_rsp;
  apb_win_req_t                    tiu_apb_req;
  apb_win_rsp_t                    tiu_apb_rsp;

  // Debug counters
  apb_win_req_t                    cnt_apb_req;
  apb_win_rsp_t                    cnt_apb_rsp;

  // Trace encoder
  apb_win_req_t                    trc_apb_req;
  apb_win_rsp_t                    trc_apb_rsp;
  logic         [      WORD_W-1:0] csr_rd_data_cnt;
  logic         [             3:0] late_count;
  logic                            seq_issue;
  logic         [ HOLD_CAUSES-1:0] hold_cause;
  logic         [             1:0] dma_beats;

  // Debug unit
  logic                            step_req;
  logic                            dbg_halt_req;
  logic                            break_req;
  logic                            start_write;
  logic                            start_pc_write;
  logic                            watch_req;
  logic                            core_active;
  logic                            core_window;
  logic                            precise_trap;
  apb_win_req_t                    dbg_apb_req;
  apb_win_rsp_t                    dbg_apb_rsp;
  logic                            seq_head_valid;
  pc_t                             seq_head_pc;
  dbg_access_t                     dmem_access;
  dbg_access_t                     vmem_access        [              2];

  // ===========================================================================
  // Front end
  // ===========================================================================

  mvd_fetch u_fetch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (fetch_start),
      .i_start_pc    (start_pc),
      .i_stop        (fetch_stop),
      .i_entry_valid (entry_valid),
      .i_entry_pc    (entry_pc),
      .i_restore     (restore),
      .i_kill        (kill),
      .i_issue       (issue),
      .i_branch_valid(branch_valid),
      .i_branch_pc   (branch_pc),
      .i_halt_stop   (halt_stop),
      .i_setup_valid (setup_valid),
      .i_setup_lid   (setup_lid),
      .i_setup_start (setup_start),
      .i_setup_end   (setup_end),
      .i_setup_count (setup_count),
      .o_di_valid    (di_valid),
      .o_di_pc       (di_pc),
      .o_di_packet   (di_packet),
      .o_di_next_pc  (di_next_pc),
      .o_next_pc     (next_pc),
      .i_csr_rd_addr (csr_rd_addr),
      .o_csr_rd_data (csr_rd_data_fetch),
      .i_csr_wr      (csr_wr),
      .i_pf_valid    (pf_valid),
      .i_pf_pc       (pf_pc),
      .o_pf_grant    (pf_grant),
      .o_pf_rvalid   (pf_rvalid),
      .o_pf_rdata    (pf_rdata),
      .i_imem_req    (imem_axi_req),
      .o_imem_grant  (imem_axi_grant),
      .o_imem_rvalid (imem_axi_rvalid),
      .o_imem_rdata  (imem_axi_rdata),
      .o_trace_loop  (trace_su_loop)
  );

  // The DI successor PC is consumed inside fetch; trap control takes the next
  // unissued PC instead
  logic unused_di_next_pc;
  assign unused_di_next_pc = ^di_next_pc;

  mvd_dispatch #(
      .LANES(LANES)
  ) u_dispatch (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_di_valid(di_valid),
      .i_di_pc(di_pc),
      .i_di_packet(di_packet),
      .o_issue(issue),
      .o_branch_valid(branch_valid),
      .o_branch_pc(branch_pc),
      .o_halt_stop(halt_stop),
      .o_setup_valid(setup_valid),
      .o_setup_lid(setup_lid),
      .o_setup_start(setup_start),
      .o_setup_end(setup_end),
      .o_setup_count(setup_count),
      .i_block(block),
      .i_epc(epc),
      .i_kill(kill),
      .o_dec_trap_valid(dec_trap_valid),
      .o_dec_trap_cause(dec_trap_cause),
      .o_rti_commit(rti_commit),
      .o_su_valid(su_valid),
      .o_su_pc(su_pc),
      .o_su_s0(su_s0),
      .o_su_s1(su_s1),
      .o_su_sls(su_sls),
      .o_ctl_wr_valid(ctl_wr_valid),
      .o_ctl_wr_idx(ctl_wr_idx),
      .o_ctl_wr_data(ctl_wr_data),
      .o_rd_idx(rd_idx),
      .i_rd_data(rd_data),
      .i_pred(pred),
      .o_vec_issue(vec_issue),
      .i_va_half(va_half),
      .i_mcfg(mcfg),
      .o_di_clean(di_clean),
      .o_op_start_l(op_start_l),
      .o_op_wait(op_wait),
      .o_op_vrel(op_vrel),
      .o_op_ibpf(op_ibpf),
      .o_op_rti(op_rti),
      .o_di_kernel(di_kernel),
      .o_di_pushes(di_pushes),
      .o_di_pops(di_pops),
      .i_loose(core_mode),
      .i_cpl_hold(cpl_hold),
      .i_bcq_short(bcq_short),
      .i_coupling_trap(coupling_trap),
      .i_overwrite_trap(overwrite_trap),
      .i_handler_trap(handler_trap),
      .i_bcq_word(bcq_word),
      .i_seq_rd_idx(seq_rd_idx),
      .o_trig_cmd(trig_cmd),
      .o_csr_rd_addr(csr_rd_addr),
      .i_csr_rd_data     (csr_rd_data_lane | csr_rd_data_vmem | csr_rd_data_mmrf |
                          csr_rd_data_tiu | csr_rd_data_dma | csr_rd_data_cnt |
                          csr_rd_data_couple),
      .i_core_csr_rd_data(csr_rd_data_core),
      .i_loop_csr_rd_data(csr_rd_data_fetch),
      .o_csr_wr_spec(csr_wr_spec),
      .o_csr_wr(csr_wr),
      .o_trace_issue(trace_issue[0]),
      .o_trace_csr0(trace_csr[0]),
      .o_trace_ctl(trace_ctl)
  );

  mvd_csr u_csr (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_issue             (issue),
      .i_issue_pc          (di_pc),
      .i_dec_trap_valid    (dec_trap_valid),
      .i_dec_trap_cause    (dec_trap_cause),
      .i_halt_op           (halt_stop),
      .i_rti_issue         (issue && op_rti),
      .i_rti_commit        (rti_commit),
      .o_block             (block),
      .o_epc               (epc),
      .i_csr_rd_addr       (csr_rd_addr),
      .o_csr_rd_data       (csr_rd_data_core),
      .i_csr_wr_spec       (csr_wr_spec),
      .i_csr_wr            (csr_wr),
      .i_next_pc           (next_pc),
      .o_start             (fetch_start),
      .o_stop              (fetch_stop),
      .o_entry_valid       (entry_valid),
      .o_entry_pc          (entry_pc),
      .o_restore           (restore),
      .o_kill              (kill),
      .i_trap_su           (trap_su),
      .i_trap_vmem         (trap_vmem),
      .i_run_req           (run_req),
      .i_step_req          (step_req),
      .i_halt_req          (dbg_halt_req),
      .i_break_req         (break_req),
      .i_watch_req         (watch_req),
      .i_trap_halt         (trap_halt),
      .o_halted            (o_halted),
      .o_running           (running),
      .o_halt_pc_valid     (halt_pc_valid),
      .o_halt_pc           (halt_pc),
      .o_trap_valid        (trap_valid),
      .o_trap_cause        (trap_cause),
      .o_trap_pc           (trap_pc),
      .o_trap_tval         (trap_tval),
      .o_active            (core_active),
      .o_window            (core_window),
      .o_precise           (precise_trap),
      .i_irq_req           (irq_req),
      .i_irq_line          (irq_line),
      .o_irq_ack           (irq_ack),
      .i_seq_dec_trap_valid(seq_dec_trap_valid),
      .i_seq_dec_trap_cause(seq_dec_trap_cause),
      .i_vec_issue         (vec_issue.valid || seq_vec.valid),
      .i_mode              (core_mode),
      .i_seq_busy          (seq_busy),
      .i_suspended         (seq_suspended),
      .i_seq_change        (seq_change),
      .i_trig_claim        (trig_rsp.start_ok),
      .i_trig_cancelled    (trig_rsp.cancelled),
      .i_eseq_now          (eseq_now),
      .o_flush             (flush),
      .o_suspend           (suspend),
      .o_handler           (handler),
      .o_estatus_mode      (estatus_mode),
      .o_eseq              (eseq),
      .o_irq_ack_line      (irq_ack_line),
      .o_trace_trap        (trace_trap)
  );

  // ===========================================================================
  // Coupling control
  // ===========================================================================

  mvd_couple #(
      .LANES(LANES)
  ) u_couple (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_di_clean          (di_clean),
      .i_op_start_l        (op_start_l),
      .i_op_wait           (op_wait),
      .i_op_vrel           (op_vrel),
      .i_op_ibpf           (op_ibpf),
      .i_op_rti            (op_rti),
      .i_di_kernel         (di_kernel),
      .i_di_pushes         (di_pushes),
      .i_di_pops           (di_pops),
      .i_su_issue          (issue),
      .i_su_vec_issue      (vec_issue.valid),
      .i_su_dec_trap       (dec_trap_valid),
      .o_loose             (core_mode),
      .o_hold              (cpl_hold),
      .o_bcq_short         (bcq_short),
      .o_coupling_trap     (coupling_trap),
      .o_overwrite_trap    (overwrite_trap),
      .o_handler_trap      (handler_trap),
      .o_bcq_word          (bcq_word),
      .o_seq_rd_idx        (seq_rd_idx),
      .i_seq_rd_data       (seq_rd_data),
      .i_va_half           (va_half),
      .i_mcfg              (mcfg),
      .i_bpush_valid       (bpush_valid),
      .i_bpush_data        (bpush_data),
      .i_csr_wr            (csr_wr),
      .i_csr_rd_addr       (csr_rd_addr),
      .o_csr_rd_data       (csr_rd_data_couple),
      .i_block             (block),
      .i_flush             (flush),
      .i_suspend           (suspend),
      .i_kill              (kill),
      .i_rti_commit        (rti_commit),
      .i_handler           (handler),
      .i_estatus_mode      (estatus_mode),
      .i_eseq              (eseq),
      .o_seq_dec_trap_valid(seq_dec_trap_valid),
      .o_seq_dec_trap_cause(seq_dec_trap_cause),
      .o_running           (seq_busy),
      .o_suspended         (seq_suspended),
      .o_seq_change        (seq_change),
      .o_eseq_now          (eseq_now),
      .o_seq_vec           (seq_vec),
      .o_bpop_wr_spec      (bpop_wr_spec),
      .o_bpop_wr           (bpop_wr),
      .o_trace_issue       (trace_issue[1]),
      .o_imem_valid        (pf_valid),
      .o_imem_pc           (pf_pc),
      .i_imem_grant        (pf_grant),
      .i_imem_rvalid       (pf_rvalid),
      .i_imem_rdata        (pf_rdata),
      .i_trig_req          (trig_req),
      .o_trig_rsp          (trig_rsp),
      .i_trig_armed        (trig_armed),
      .i_trig_prefetch     (trig_prefetch),
      .o_hold_cause        (couple_hold_cause),
      .o_seq_head_valid    (seq_head_valid),
      .o_seq_head_pc       (seq_head_pc),
      .o_trace_seq         (trace_seq)
  );

  // The debug-halt cause has no hold of its own in the coupling control, so
  // the counters take the halted state instead
  always_comb begin
    hold_cause             = couple_hold_cause;
    hold_cause[HOLD_DEBUG] = o_halted;
  end

  assign seq_issue                 = trace_issue[1].valid;

  // Kernel packets read their .vs operands through the V0 and V1 ports, which
  // SU packets leave unused in loose mode
  assign seq_rd_data[0]            = rd_data[2];
  assign seq_rd_data[1]            = rd_data[3];

  // A bpop reaches the VAGU as a CSR write. It takes the VAGU's write port in
  // its cycle, where a csrw of a VAGU register by the SU is a program error.
  assign vmem_csr_wr_spec          = bpop_wr_spec.valid ? bpop_wr_spec : csr_wr_spec;
  assign vmem_csr_wr               = bpop_wr.valid ? bpop_wr : csr_wr;
  assign trace_csr[TRACE_CSR_BPOP] = bpop_wr;

  // ===========================================================================
  // Scalar unit
  // ===========================================================================

  mvd_scalar u_scalar (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_su_valid       (su_valid),
      .i_su_pc          (su_pc),
      .i_su_s0          (su_s0),
      .i_su_s1          (su_s1),
      .i_su_sls         (su_sls),
      .i_ctl_wr_valid   (ctl_wr_valid),
      .i_ctl_wr_idx     (ctl_wr_idx),
      .i_ctl_wr_data    (ctl_wr_data),
      .i_rd_idx         (rd_idx),
      .o_rd_data        (rd_data),
      .o_pred           (pred),
      .i_v2s_valid      (v2s_valid),
      .i_v2s_idx        (v2s_idx),
      .i_v2s_data       (v2s_data),
      .i_kill           (kill),
      .o_trap           (trap_su),
      .o_dbg_access     (dmem_access),
      .o_bpush_valid    (bpush_valid),
      .o_bpush_data     (bpush_data),
      .i_dmem_dma_req   (dmem_dma_req),
      .o_dmem_dma_grant (dmem_dma_grant),
      .i_dmem_axi_req   (dmem_axi_req),
      .o_dmem_axi_grant (dmem_axi_grant),
      .o_dmem_rvalid_dma(dmem_dma_rvalid),
      .o_dmem_rvalid_axi(dmem_axi_rvalid),
      .o_dmem_rdata     (dmem_rdata),
      .o_trace_srf      (trace_srf),
      .o_trace_pred     (trace_pred),
      .o_trace_dmem     (trace_dmem)
  );

  // ===========================================================================
  // Vector issue, lanes and vector memory
  // ===========================================================================

  mvd_vissue u_vissue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_kill     (kill),
      .i_vec_issue(vec_issue),
      .i_seq_vec  (seq_vec),
      .o_vec      (vec)
  );

  mvd_lane_array #(
      .LANES(LANES)
  ) u_lane_array (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_vec          (vec),
      .i_kill         (kill),
      .o_v2s_valid    (v2s_valid),
      .o_v2s_idx      (v2s_idx),
      .o_v2s_data     (v2s_data),
      .i_csr_rd_addr  (csr_rd_addr),
      .o_csr_rd_data  (csr_rd_data_lane),
      .i_csr_wr       (csr_wr),
      .o_st_data      (st_data),
      .o_st_mask      (st_mask),
      .i_ld_valid     (ld_valid),
      .i_ld_vd        (ld_vd),
      .i_ld_mask      (ld_mask),
      .i_ld_data      (ld_data),
      .o_src          (lane_src),
      .o_src_mask     (lane_src_mask),
      .o_src_b        (lane_src_b),
      .i_mmrf_valid   (mmrf_res_valid),
      .i_mmrf_data    (mmrf_res_data),
      .i_shuf_valid   (shuf_res_valid),
      .i_shuf_data    (shuf_res_data),
      .o_trace_vrf    (trace_vrf),
      .o_trace_vpred  (trace_vpred),
      .o_trace_acc    (trace_acc),
      .o_trace_csr3   (trace_csr[TRACE_CSR_SC]),
      .o_trace_csr3_v1(trace_csr_sc_v1),
      .o_trace_bexp   (trace_csr[TRACE_CSR_BEXP])
  );

  mvd_mmrf #(
      .LANES(LANES)
  ) u_mmrf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_kill       (kill),
      .i_vec        (vec),
      .o_mcfg       (mcfg),
      .i_src        (lane_src),
      .o_res_valid  (mmrf_res_valid),
      .o_res_data   (mmrf_res_data),
      .o_st_data    (mmrf_st_data),
      .i_ld_valid   (ld_mmrf),
      .i_ld_data    (ld_data),
      .i_csr_rd_addr(csr_rd_addr),
      .o_csr_rd_data(csr_rd_data_mmrf),
      .o_trace_mmrf (trace_mmrf),
      .o_trace_csr  (trace_csr[TRACE_CSR_MCFG])
  );

  mvd_shuf #(
      .LANES(LANES)
  ) u_shuf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_kill       (kill),
      .i_vec        (vec),
      .i_src        (lane_src),
      .i_src_mask   (lane_src_mask),
      .i_src_b      (lane_src_b),
      .o_res_valid  (shuf_res_valid),
      .o_res_data   (shuf_res_data),
      .i_tmem_req   (tmem_axi_req),
      .o_tmem_grant (tmem_axi_grant),
      .o_tmem_rvalid(tmem_axi_rvalid),
      .o_tmem_rdata (tmem_axi_rdata),
      .o_trace_tmem (trace_tmem)
  );

  mvd_vmem #(
      .LANES(LANES)
  ) u_vmem (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_vec            (vec),
      .i_st_data        (st_data),
      .i_st_mask        (st_mask),
      .i_mmrf_st_data   (mmrf_st_data),
      .o_ld_mmrf        (ld_mmrf),
      .o_ld_valid       (ld_valid),
      .o_ld_vd          (ld_vd),
      .o_ld_mask        (ld_mask),
      .o_ld_data        (ld_data),
      .i_kill           (kill),
      .o_trap           (trap_vmem),
      .o_va_half        (va_half),
      .o_dbg_access     (vmem_access),
      .i_csr_rd_addr    (csr_rd_addr),
      .o_csr_rd_data    (csr_rd_data_vmem),
      .i_csr_wr_spec    (vmem_csr_wr_spec),
      .i_csr_wr         (vmem_csr_wr),
      .i_vmem_dma_req   (vmem_dma_req),
      .o_vmem_dma_grant (vmem_dma_grant),
      .i_vmem_axi_req   (vmem_axi_req),
      .o_vmem_axi_grant (vmem_axi_grant),
      .o_vmem_rvalid_dma(vmem_dma_rvalid),
      .o_vmem_rvalid_axi(vmem_axi_rvalid),
      .o_vmem_rdata     (vmem_rdata),
      .o_vmem_rerror    (vmem_rerror),
      .i_parity_inject  (parity_inject),
      .o_trace_vmem     (trace_vmem),
      .o_trace_csr1     (trace_csr[1]),
      .o_trace_csr2     (trace_csr[2])
  );

  // ===========================================================================
  // AXI subordinate and control registers
  // ===========================================================================

  mvd_axi_sub u_axi_sub (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_s_awid      (i_s_awid),
      .i_s_awaddr    (i_s_awaddr),
      .i_s_awlen     (i_s_awlen),
      .i_s_awsize    (i_s_awsize),
      .i_s_awburst   (i_s_awburst),
      .i_s_awvalid   (i_s_awvalid),
      .o_s_awready   (o_s_awready),
      .i_s_wdata     (i_s_wdata),
      .i_s_wstrb     (i_s_wstrb),
      .i_s_wlast     (i_s_wlast),
      .i_s_wvalid    (i_s_wvalid),
      .o_s_wready    (o_s_wready),
      .o_s_bid       (o_s_bid),
      .o_s_bresp     (o_s_bresp),
      .o_s_bvalid    (o_s_bvalid),
      .i_s_bready    (i_s_bready),
      .i_s_arid      (i_s_arid),
      .i_s_araddr    (i_s_araddr),
      .i_s_arlen     (i_s_arlen),
      .i_s_arsize    (i_s_arsize),
      .i_s_arburst   (i_s_arburst),
      .i_s_arvalid   (i_s_arvalid),
      .o_s_arready   (o_s_arready),
      .o_s_rid       (o_s_rid),
      .o_s_rdata     (o_s_rdata),
      .o_s_rresp     (o_s_rresp),
      .o_s_rlast     (o_s_rlast),
      .o_s_rvalid    (o_s_rvalid),
      .i_s_rready    (i_s_rready),
      .o_imem_req    (imem_axi_req),
      .i_imem_grant  (imem_axi_grant),
      .i_imem_rvalid (imem_axi_rvalid),
      .i_imem_rdata  (imem_axi_rdata),
      .o_dmem_req    (dmem_axi_req),
      .i_dmem_grant  (dmem_axi_grant),
      .i_dmem_rvalid (dmem_axi_rvalid),
      .i_dmem_rdata  (dmem_rdata),
      .o_vmem_req    (vmem_axi_req),
      .i_vmem_grant  (vmem_axi_grant),
      .i_vmem_rvalid (vmem_axi_rvalid),
      .i_vmem_rdata  (vmem_rdata),
      .i_vmem_rerror (vmem_rerror),
      .i_tmem_present(1'b1),
      .o_tmem_req    (tmem_axi_req),
      .i_tmem_grant  (tmem_axi_grant),
      .i_tmem_rvalid (tmem_axi_rvalid),
      .i_tmem_rdata  (tmem_axi_rdata)
  );

  mvd_ctrl u_ctrl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .i_pprot         (i_pprot),
      .o_prdata        (o_prdata),
      .o_pready        (o_pready),
      .o_pslverr       (o_pslverr),
      .o_run_req       (run_req),
      .o_halt_req      (halt_req),
      .o_step_req      (step_req),
      .o_start_write   (start_write),
      .o_start_pc_write(start_pc_write),
      .o_trap_halt     (trap_halt),
      .o_start_pc      (start_pc),
      .i_halted        (o_halted),
      .i_running       (running),
      .i_mode          (core_mode),
      .i_seq_busy      (seq_busy),
      .i_halt_pc_valid (halt_pc_valid),
      .i_halt_pc       (halt_pc),
      .i_trap_valid    (trap_valid),
      .i_trap_cause    (trap_cause),
      .i_trap_pc       (trap_pc),
      .i_trap_tval     (trap_tval),
      .o_parity_inject (parity_inject),
      .o_dbg_apb_req   (dbg_apb_req),
      .i_dbg_apb_rsp   (dbg_apb_rsp),
      .o_dma_apb_req   (dma_apb_req),
      .i_dma_apb_rsp   (dma_apb_rsp),
      .o_tiu_apb_req   (tiu_apb_req),
      .i_tiu_apb_rsp   (tiu_apb_rsp),
      .o_cnt_apb_req   (cnt_apb_req),
      .i_cnt_apb_rsp   (cnt_apb_rsp),
      .o_trc_apb_req   (trc_apb_req),
      .i_trc_apb_rsp   (trc_apb_rsp)
  );

  // ===========================================================================
  // Debug unit
  // ===========================================================================

  mvd_dbg u_dbg (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_apb_req       (dbg_apb_req),
      .o_apb_rsp       (dbg_apb_rsp),
      .i_start_write   (start_write),
      .i_start_pc_write(start_pc_write),
      .i_halt_req      (halt_req),
      .i_step_req      (step_req),
      .i_start         (fetch_start),
      .i_active        (core_active),
      .i_halted        (o_halted),
      .i_window        (core_window),
      .i_entry         (flush || suspend),
      .i_kill          (kill),
      .i_precise       (precise_trap),
      .i_su_next_valid (di_valid),
      .i_su_next_pc    (di_pc),
      .i_su_issue      (issue),
      .i_seq_busy      (seq_busy),
      .i_seq_next_valid(seq_head_valid),
      .i_seq_next_pc   (seq_head_pc),
      .i_seq_issue     (seq_issue),
      .i_dmem_access   (dmem_access),
      .i_vmem_access   (vmem_access),
      .o_halt_req      (dbg_halt_req),
      .o_break_req     (break_req),
      .o_watch_req     (watch_req)
  );

  // ===========================================================================
  // Interrupts and triggers
  // ===========================================================================

  mvd_tiu u_tiu (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_irq          (i_irq),
      .i_sys_time     (i_sys_time),
      .o_irq          (o_irq),
      .o_irq_req      (irq_req),
      .o_irq_line     (irq_line),
      .i_irq_ack      (irq_ack),
      .i_irq_ack_line (irq_ack_line),
      .i_dma_done     (dma_done_event),
      .i_dma_error    (dma_error_event),
      .i_trig_cmd     (trig_cmd),
      .o_trig_req     (trig_req),
      .i_trig_rsp     (trig_rsp),
      .o_trig_armed   (trig_armed),
      .o_trig_prefetch(trig_prefetch),
      .i_csr_rd_addr  (csr_rd_addr),
      .o_csr_rd_data  (csr_rd_data_tiu),
      .i_csr_wr       (csr_wr),
      .i_apb_req      (tiu_apb_req),
      .o_apb_rsp      (tiu_apb_rsp),
      .o_late_count   (late_count)
  );

  mvd_counters u_counters (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_su_issue   (issue),
      .i_seq_issue  (seq_issue),
      .i_hold       (hold_cause),
      .i_late_count (late_count),
      .i_dma_beats  (dma_beats),
      .i_csr_rd_addr(csr_rd_addr),
      .o_csr_rd_data(csr_rd_data_cnt),
      .i_csr_wr     (csr_wr),
      .i_apb_req    (cnt_apb_req),
      .o_apb_rsp    (cnt_apb_rsp)
  );

  // ===========================================================================
  // DMA
  // ===========================================================================

  mvd_dma u_dma (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_csr_rd_addr(csr_rd_addr),
      .o_csr_rd_data(csr_rd_data_dma),
      .i_csr_wr     (csr_wr),
      .i_apb_req    (dma_apb_req),
      .o_apb_rsp    (dma_apb_rsp),
      .o_done_event (dma_done_event),
      .o_error_event(dma_error_event),
      .o_beats      (dma_beats),
      .o_m_awid     (o_m_awid),
      .o_m_awaddr   (o_m_awaddr),
      .o_m_awlen    (o_m_awlen),
      .o_m_awsize   (o_m_awsize),
      .o_m_awburst  (o_m_awburst),
      .o_m_awvalid  (o_m_awvalid),
      .i_m_awready  (i_m_awready),
      .o_m_wdata    (o_m_wdata),
      .o_m_wstrb    (o_m_wstrb),
      .o_m_wlast    (o_m_wlast),
      .o_m_wvalid   (o_m_wvalid),
      .i_m_wready   (i_m_wready),
      .i_m_bid      (i_m_bid),
      .i_m_bresp    (i_m_bresp),
      .i_m_bvalid   (i_m_bvalid),
      .o_m_bready   (o_m_bready),
      .o_m_arid     (o_m_arid),
      .o_m_araddr   (o_m_araddr),
      .o_m_arlen    (o_m_arlen),
      .o_m_arsize   (o_m_arsize),
      .o_m_arburst  (o_m_arburst),
      .o_m_arvalid  (o_m_arvalid),
      .i_m_arready  (i_m_arready),
      .i_m_rid      (i_m_rid),
      .i_m_rdata    (i_m_rdata),
      .i_m_rresp    (i_m_rresp),
      .i_m_rlast    (i_m_rlast),
      .i_m_rvalid   (i_m_rvalid),
      .o_m_rready   (o_m_rready),
      .o_dmem_req   (dmem_dma_req),
      .i_dmem_grant (dmem_dma_grant),
      .i_dmem_rvalid(dmem_dma_rvalid),
      .i_dmem_rdata (dmem_rdata),
      .o_vmem_req   (vmem_dma_req),
      .i_vmem_grant (vmem_dma_grant),
      .i_vmem_rvalid(vmem_dma_rvalid),
      .i_vmem_rdata (vmem_rdata),
      .i_vmem_rerror(vmem_rerror)
  );

  // ===========================================================================
  // Trace encoder
  // ===========================================================================

  mvd_trace u_trace (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_apb_req      (trc_apb_req),
      .o_apb_rsp      (trc_apb_rsp),
      .i_su_issue     (trace_issue[0].valid),
      .i_k_issue      (trace_issue[1].valid),
      .i_ctl          (trace_ctl),
      .i_su_loop      (trace_su_loop),
      .i_seq          (trace_seq),
      .i_csr_wr       (trace_csr[TRACE_CSR_CSRW]),
      .i_trap         (trace_trap),
      .i_entry_valid  (entry_valid),
      .i_entry_pc     (entry_pc),
      .i_kill         (kill),
      .i_halt_pc_valid(halt_pc_valid),
      .i_halt_pc      (halt_pc),
      .i_start        (fetch_start),
      .i_start_pc     (start_pc),
      .i_next_pc      (next_pc),
      .i_mode         (core_mode),
      .i_handler      (handler),
      .i_estatus_mode (estatus_mode),
      .i_eseq         (eseq),
      .i_sys_time     (i_sys_time),
      .o_atdata       (o_atdata),
      .o_atbytes      (o_atbytes),
      .o_atid         (o_atid),
      .o_atvalid      (o_atvalid),
      .i_atready      (i_atready),
      .i_afvalid      (i_afvalid),
      .o_afready      (o_afready)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_bus_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_psel, i_penable, i_s_awvalid, i_s_wvalid, i_s_bready, i_s_arvalid, i_s_rready}
  ));

endmodule

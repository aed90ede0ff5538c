module cmg_agent_core
  import cmg_pkg::*;
#(
    parameter cmg_cfg_t Cfg = CmgCfgSmall,
    parameter type req_flit_t = cmg_req_flit_t,
    parameter type fwd_flit_t = cmg_fwd_flit_t,
    parameter type rsp_flit_t = cmg_rsp_flit_t
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       clear_i,
    input logic         [TileIdW-1:0] tile_id_i,
    input cmg_csr_cfg_t               csr_cfg_i,
    input logic                       doorbell_i,
    input logic                       err_irq_i,

    // register bus
    input  logic           reg_wr_valid_i,
    output logic           reg_wr_ready_o,
    input  cmg_reg_wr_t    reg_wr_i,
    output logic           reg_wr_done_o,
    output logic           reg_wr_err_o,
    input  logic           reg_rd_valid_i,
    output logic           reg_rd_ready_o,
    input  cmg_reg_rd_t    reg_rd_i,
    output logic           reg_rd_rsp_valid_o,
    input  logic           reg_rd_rsp_ready_i,
    output cmg_reg_rdata_t reg_rd_rsp_o,

    output logic wait_held_o,
    output logic irq_o,
    output logic enable_o,

    // network interface
    output logic      req_valid_o,
    input  logic      req_ready_i,
    output req_flit_t req_o,
    output logic      rsp_out_valid_o,
    input  logic      rsp_out_ready_i,
    output rsp_flit_t rsp_out_o,
    input  logic      fwd_valid_i,
    output logic      fwd_ready_o,
    input  fwd_flit_t fwd_i,
    input  logic      rsp_in_valid_i,
    output logic      rsp_in_ready_o,
    input  rsp_flit_t rsp_in_i,

    // lease records to the error log
    output logic         err_valid_o,
    input  logic         err_ready_i,
    output cmg_err_rec_t err_o
);

  logic      [ LockAddrW-1:0]                acq_addr;
  logic                                      acq_shared;
  logic      [   WindowW-1:0]                acq_window;
  logic                                      acq_beat;
  logic                                      acq_fire;
  logic                                      acq_has_free;
  logic                                      acq_can_alloc;
  logic      [     NextW-1:0]                acq_index;
  logic      [     NextW-1:0]                rel_index;
  logic                                      rel_clear;
  logic                                      rel_fire;
  logic      [   NumNext-1:0]                next_live;
  logic      [   NumNext-1:0]                next_succ;

  logic                                      req_space;
  logic                                      rsp_space;
  logic                                      launch;
  logic                                      window_req_valid;
  req_flit_t                                 window_req;
  logic                                      lock_req_valid;
  req_flit_t                                 lock_req;
  logic                                      lock_rsp_valid;
  rsp_flit_t                                 lock_rsp;

  logic                                      defer_req_valid;
  req_flit_t                                 defer_req;
  logic                                      defer_req_taken;
  logic                                      stat_valid;
  req_flit_t                                 stat;
  logic                                      stat_taken;
  logic                                      defer_rsp_valid;
  rsp_flit_t                                 defer_rsp;
  logic                                      defer_rsp_taken;
  logic                                      purge_valid;
  req_flit_t                                 purge;
  logic                                      purge_taken;
  logic                                      purge_done;

  logic                                      acq_sent;
  logic      [     NextW-1:0]                acq_sent_index;

  logic                                      next_fwd_valid;
  fwd_flit_t                                 next_fwd;
  logic                                      next_rsp_valid;
  logic                                      window_rsp_valid;
  rsp_flit_t                                 rsp;

  logic                                      grant_valid;
  logic      [   WindowW-1:0]                grant_window;
  logic                                      grant_poison;
  logic                                      grant_shared;
  logic                                      release_all;
  logic                                      next_busy;

  logic                                      stale_wake;
  logic                                      wake_busy;
  logic                                      lease_irq;
  logic      [   NumNext-1:0]                lock_held;
  logic      [   NumNext-1:0][LockAddrW-4:0] lock_word;
  logic      [   NumNext-1:0]                lock_report;
  logic      [NumWindows-1:0]                range_held;
  logic      [NumWindows-1:0][  DomainW-1:0] range_domain;

  cmg_agent_window #(
      .Cfg       (Cfg),
      .req_flit_t(req_flit_t),
      .rsp_flit_t(rsp_flit_t)
  ) u_window (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .enable_i          (enable_o),
      .tile_id_i         (tile_id_i),
      .doorbell_i        (doorbell_i),
      .err_irq_i         (err_irq_i),
      .lease_irq_i       (lease_irq),
      .reg_wr_valid_i    (reg_wr_valid_i),
      .reg_wr_ready_o    (reg_wr_ready_o),
      .reg_wr_i          (reg_wr_i),
      .reg_wr_done_o     (reg_wr_done_o),
      .reg_wr_err_o      (reg_wr_err_o),
      .reg_rd_valid_i    (reg_rd_valid_i),
      .reg_rd_ready_o    (reg_rd_ready_o),
      .reg_rd_i          (reg_rd_i),
      .reg_rd_rsp_valid_o(reg_rd_rsp_valid_o),
      .reg_rd_rsp_ready_i(reg_rd_rsp_ready_i),
      .reg_rd_rsp_o      (reg_rd_rsp_o),
      .wait_held_o       (wait_held_o),
      .irq_o             (irq_o),
      .acq_addr_o        (acq_addr),
      .acq_shared_o      (acq_shared),
      .acq_window_o      (acq_window),
      .acq_beat_o        (acq_beat),
      .acq_fire_o        (acq_fire),
      .acq_has_free_i    (acq_has_free),
      .acq_can_alloc_i   (acq_can_alloc),
      .acq_index_i       (acq_index),
      .rel_index_o       (rel_index),
      .rel_clear_o       (rel_clear),
      .rel_fire_o        (rel_fire),
      .next_live_i       (next_live),
      .next_succ_i       (next_succ),
      .next_word_i       (lock_word),
      .req_space_i       (req_space),
      .rsp_space_i       (rsp_space),
      .launch_o          (launch),
      .launch_req_valid_o(window_req_valid),
      .launch_req_o      (window_req),
      .grant_valid_i     (grant_valid),
      .grant_window_i    (grant_window),
      .grant_poison_i    (grant_poison),
      .grant_shared_i    (grant_shared),
      .rsp_valid_i       (window_rsp_valid),
      .rsp_i             (rsp),
      .stale_wake_o      (stale_wake),
      .range_held_o      (range_held),
      .range_domain_o    (range_domain)
  );

  cmg_agent_next #(
      .Cfg       (Cfg),
      .req_flit_t(req_flit_t),
      .fwd_flit_t(fwd_flit_t),
      .rsp_flit_t(rsp_flit_t)
  ) u_next (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tile_id_i         (tile_id_i),
      .csr_cfg_i         (csr_cfg_i),
      .acq_addr_i        (acq_addr),
      .acq_shared_i      (acq_shared),
      .acq_window_i      (acq_window),
      .acq_beat_i        (acq_beat),
      .acq_fire_i        (acq_fire),
      .acq_has_free_o    (acq_has_free),
      .acq_can_alloc_o   (acq_can_alloc),
      .acq_index_o       (acq_index),
      .rel_index_i       (rel_index),
      .rel_clear_i       (rel_clear),
      .rel_fire_i        (rel_fire),
      .live_o            (next_live),
      .succ_o            (next_succ),
      .launch_req_valid_o(lock_req_valid),
      .launch_req_o      (lock_req),
      .launch_rsp_valid_o(lock_rsp_valid),
      .launch_rsp_o      (lock_rsp),
      .defer_req_valid_o (defer_req_valid),
      .defer_req_o       (defer_req),
      .defer_req_taken_i (defer_req_taken),
      .stat_valid_o      (stat_valid),
      .stat_o            (stat),
      .stat_taken_i      (stat_taken),
      .defer_rsp_valid_o (defer_rsp_valid),
      .defer_rsp_o       (defer_rsp),
      .defer_rsp_taken_i (defer_rsp_taken),
      .acq_sent_i        (acq_sent),
      .acq_sent_index_i  (acq_sent_index),
      .fwd_valid_i       (next_fwd_valid),
      .fwd_i             (next_fwd),
      .rsp_valid_i       (next_rsp_valid),
      .rsp_i             (rsp),
      .grant_valid_o     (grant_valid),
      .grant_window_o    (grant_window),
      .grant_poison_o    (grant_poison),
      .grant_shared_o    (grant_shared),
      .release_all_i     (release_all),
      .busy_o            (next_busy),
      .held_o            (lock_held),
      .word_o            (lock_word),
      .report_i          (lock_report)
  );


  cmg_agent_msg #(
      .Cfg       (Cfg),
      .req_flit_t(req_flit_t),
      .fwd_flit_t(fwd_flit_t),
      .rsp_flit_t(rsp_flit_t)
  ) u_msg (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tile_id_i         (tile_id_i),
      .launch_i          (launch),
      .window_req_valid_i(window_req_valid),
      .window_req_i      (window_req),
      .lock_req_valid_i  (lock_req_valid),
      .lock_req_i        (lock_req),
      .lock_rsp_valid_i  (lock_rsp_valid),
      .lock_rsp_i        (lock_rsp),
      .req_space_o       (req_space),
      .rsp_space_o       (rsp_space),
      .defer_req_valid_i (defer_req_valid),
      .defer_req_i       (defer_req),
      .defer_req_taken_o (defer_req_taken),
      .purge_valid_i     (purge_valid),
      .purge_i           (purge),
      .purge_taken_o     (purge_taken),
      .stat_valid_i      (stat_valid),
      .stat_i            (stat),
      .stat_taken_o      (stat_taken),
      .defer_rsp_valid_i (defer_rsp_valid),
      .defer_rsp_i       (defer_rsp),
      .defer_rsp_taken_o (defer_rsp_taken),
      .acq_sent_o        (acq_sent),
      .acq_sent_index_o  (acq_sent_index),
      .req_valid_o       (req_valid_o),
      .req_ready_i       (req_ready_i),
      .req_o             (req_o),
      .rsp_out_valid_o   (rsp_out_valid_o),
      .rsp_out_ready_i   (rsp_out_ready_i),
      .rsp_out_o         (rsp_out_o),
      .fwd_valid_i       (fwd_valid_i),
      .fwd_ready_o       (fwd_ready_o),
      .fwd_i             (fwd_i),
      .rsp_in_valid_i    (rsp_in_valid_i),
      .rsp_in_ready_o    (rsp_in_ready_o),
      .rsp_in_i          (rsp_in_i),
      .next_fwd_valid_o  (next_fwd_valid),
      .next_fwd_o        (next_fwd),
      .next_rsp_valid_o  (next_rsp_valid),
      .window_rsp_valid_o(window_rsp_valid),
      .rsp_o             (rsp),
      .purge_done_o      (purge_done),
      .stale_wake_i      (stale_wake),
      .wake_busy_o       (wake_busy)
  );

  cmg_recovery #(
      .Cfg       (Cfg),
      .req_flit_t(req_flit_t)
  ) u_recovery (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .tile_id_i     (tile_id_i),
      .lease_limit_i (csr_cfg_i.lease_limit),
      .enable_o      (enable_o),
      .release_all_o (release_all),
      .next_busy_i   (next_busy),
      .wake_busy_i   (wake_busy),
      .purge_valid_o (purge_valid),
      .purge_o       (purge),
      .purge_taken_i (purge_taken),
      .purge_done_i  (purge_done),
      .lock_held_i   (lock_held),
      .lock_word_i   (lock_word),
      .range_held_i  (range_held),
      .range_domain_i(range_domain),
      .lock_report_o (lock_report),
      .lease_irq_o   (lease_irq),
      .err_valid_o   (err_valid_o),
      .err_ready_i   (err_ready_i),
      .err_o         (err_o)
  );

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_ready_o && rsp_in_ready_o)
  else $error("agent stopped sinking forwards or responses");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_wr_valid_i && reg_wr_ready_o |=> reg_wr_done_o)
  else $error("register write without its done pulse");
`endif

endmodule

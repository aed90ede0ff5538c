module cmg_chi_port
  import cmg_chi_pkg::*;
#(
    parameter int unsigned Entries    = ChiTrackerEntries,
    parameter type         req_flit_t = cmg_chi_req_flit_t,
    parameter type         rsp_flit_t = cmg_chi_rsp_flit_t,
    parameter type         dat_flit_t = cmg_chi_dat_flit_t,
    parameter type         amo_in_t   = cmg_amo_in_t,
    parameter type         ans_t      = cmg_chi_ans_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          joint_rst_ni,
    input  logic                          clear_i,
    input  logic         [ChiNodeIdW-1:0] node_id_i,
    input  logic         [ ChiSliceW-1:0] slice_i,
    // link layer
    input  logic                          req_valid_i,
    input  req_flit_t                     req_i,
    output logic                          req_credit_o,
    output logic                          req_hold_o,
    input  logic                          rx_dat_valid_i,
    input  dat_flit_t                     rx_dat_i,
    output logic                          rsp_valid_o,
    input  logic                          rsp_ready_i,
    output rsp_flit_t                     rsp_o,
    output logic                          tx_dat_valid_o,
    input  logic                          tx_dat_ready_i,
    output dat_flit_t                     tx_dat_o,
    output logic                          owed_o,
    output logic                          sactive_o,
    // AMO unit
    output logic                          amo_valid_o,
    input  logic                          amo_ready_i,
    output amo_in_t                       amo_o,
    input  logic                          ans_valid_i,
    input  ans_t                          ans_i,
    input  logic                          amo_idle_i,
    input  logic                          init_done_i,
    // error funnel and counters
    output logic                          log_valid_o,
    output cmg_chi_log_t                  log_o,
    output logic                          error_o
);

  logic                                rst_synced;
  logic                                rst_active;
  logic                                init_done;
  logic           [ChiGenerationW-1:0] generation_q;
  logic                                reset_seen_q;
  logic                                drain_q;
  cmg_chi_entry_t                      alloc_entry;
  logic           [     ChiEntryW-1:0] alloc_index;
  cmg_chi_entry_t [       Entries-1:0] entries;
  logic           [       Entries-1:0] early_owed;
  logic                                done_valid;
  cmg_chi_done_t                       done;
  logic                                early_sent;
  logic           [     ChiEntryW-1:0] early_index;
  logic                                rsp_release;
  logic           [     ChiEntryW-1:0] rsp_release_index;
  logic                                dat_release;
  logic           [     ChiEntryW-1:0] dat_release_index;
  logic                                busy;
  logic                                flits_owed;
  logic           [ChiEntryCountW-1:0] free_count;

  // own synchronizers for the subsystem reset and the end of zeroing
  cmg_sync #(
      .Stages    (2),
      .ResetValue(1'b1)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(joint_rst_ni),
      .d_i   (!rst_ni),
      .q_o   (rst_synced)
  );

  cmg_sync #(
      .Stages    (2),
      .ResetValue(1'b0)
  ) u_init_sync (
      .clk_i (clk_i),
      .rst_ni(joint_rst_ni),
      .d_i   (init_done_i),
      .q_o   (init_done)
  );

  // The clear of the port counts as a subsystem reset here, so that the generation advances
  // once for either kind of reset. The generation itself survives either reset alone.
  assign rst_active = rst_synced || clear_i;

  always_ff @(posedge clk_i or negedge joint_rst_ni) begin
    if (!joint_rst_ni) begin
      generation_q <= '0;
      reset_seen_q <= 1'b1;
    end else begin
      reset_seen_q <= rst_active;
      if (rst_active && !reset_seen_q) begin
        generation_q <= generation_q + 1'b1;
      end
    end
  end

  // no credit until the AMO unit holds no operation from before chi_rst_ni
  always_ff @(posedge clk_i or negedge joint_rst_ni) begin
    if (!joint_rst_ni) begin
      drain_q <= 1'b1;
    end else if (clear_i) begin
      drain_q <= 1'b1;
    end else if (amo_idle_i) begin
      drain_q <= 1'b0;
    end
  end

  assign req_hold_o = drain_q || rst_active || !init_done;

  cmg_chi_port_decode #(
      .req_flit_t(req_flit_t)
  ) u_decode (
      .req_i  (req_i),
      .slice_i(slice_i),
      .entry_o(alloc_entry)
  );

  cmg_chi_port_tracker #(
      .Entries   (Entries),
      .dat_flit_t(dat_flit_t),
      .amo_in_t  (amo_in_t),
      .ans_t     (ans_t)
  ) u_tracker (
      .clk_i              (clk_i),
      .rst_ni             (joint_rst_ni),
      .clear_i            (clear_i),
      .kill_i             (rst_active),
      .init_done_i        (init_done),
      .generation_i       (generation_q),
      .alloc_i            (req_valid_i),
      .alloc_entry_i      (alloc_entry),
      .alloc_index_o      (alloc_index),
      .credit_o           (req_credit_o),
      .dat_valid_i        (rx_dat_valid_i),
      .dat_i              (rx_dat_i),
      .amo_valid_o        (amo_valid_o),
      .amo_ready_i        (amo_ready_i),
      .amo_o              (amo_o),
      .ans_valid_i        (ans_valid_i),
      .ans_i              (ans_i),
      .done_valid_o       (done_valid),
      .done_o             (done),
      .log_valid_o        (log_valid_o),
      .log_o              (log_o),
      .early_sent_i       (early_sent),
      .early_index_i      (early_index),
      .rsp_release_i      (rsp_release),
      .rsp_release_index_i(rsp_release_index),
      .dat_release_i      (dat_release),
      .dat_release_index_i(dat_release_index),
      .entries_o          (entries),
      .early_owed_o       (early_owed),
      .busy_o             (busy),
      .free_count_o       (free_count)
  );

  cmg_chi_port_respond #(
      .Entries   (Entries),
      .rsp_flit_t(rsp_flit_t),
      .dat_flit_t(dat_flit_t)
  ) u_respond (
      .clk_i              (clk_i),
      .rst_ni             (joint_rst_ni),
      .clear_i            (clear_i),
      .node_id_i          (node_id_i),
      .alloc_i            (req_valid_i),
      .alloc_entry_i      (alloc_entry),
      .alloc_index_i      (alloc_index),
      .entries_i          (entries),
      .early_owed_i       (early_owed),
      .done_valid_i       (done_valid),
      .done_i             (done),
      .early_sent_o       (early_sent),
      .early_index_o      (early_index),
      .rsp_release_o      (rsp_release),
      .rsp_release_index_o(rsp_release_index),
      .dat_release_o      (dat_release),
      .dat_release_index_o(dat_release_index),
      .error_o            (error_o),
      .owed_o             (flits_owed),
      .rsp_valid_o        (rsp_valid_o),
      .rsp_ready_i        (rsp_ready_i),
      .rsp_o              (rsp_o),
      .tx_dat_valid_o     (tx_dat_valid_o),
      .tx_dat_ready_i     (tx_dat_ready_i),
      .tx_dat_o           (tx_dat_o)
  );

  assign owed_o = flits_owed || busy;
  assign sactive_o = busy || req_valid_i;

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!joint_rst_ni || clear_i)
                   req_valid_i |-> free_count != '0)
  else $error("request arrived with every tracker entry in use");

  assert property (@(posedge clk_i) disable iff (!joint_rst_ni || clear_i) sactive_o || !owed_o)
  else $error("responses owed with TXSACTIVE low");

  // the drain level comes from the AMO unit's reset domain
  realtime edge_time;

  initial begin
    forever begin
      @(posedge clk_i);
      edge_time = $realtime;
    end
  end

  always @(amo_idle_i) begin
    if (joint_rst_ni && $realtime != edge_time) begin
      $error("AMO idle level changed between clock edges");
    end
  end
`endif

endmodule

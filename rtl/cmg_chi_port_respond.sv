module cmg_chi_port_respond
  import cmg_chi_pkg::*;
#(
    parameter int unsigned Entries = ChiTrackerEntries,
    parameter type rsp_flit_t = cmg_chi_rsp_flit_t,
    parameter type dat_flit_t = cmg_chi_dat_flit_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  logic           [ChiNodeIdW-1:0] node_id_i,
    // tracker
    input  logic                            alloc_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cmg_chi_entry_t                  alloc_entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [ ChiEntryW-1:0] alloc_index_i,
    input  cmg_chi_entry_t [   Entries-1:0] entries_i,
    input  logic           [   Entries-1:0] early_owed_i,
    input  logic                            done_valid_i,
    input  cmg_chi_done_t                   done_i,
    output logic                            early_sent_o,
    output logic           [ ChiEntryW-1:0] early_index_o,
    output logic                            rsp_release_o,
    output logic           [ ChiEntryW-1:0] rsp_release_index_o,
    output logic                            dat_release_o,
    output logic           [ ChiEntryW-1:0] dat_release_index_o,
    output logic                            error_o,
    output logic                            owed_o,
    // link
    output logic                            rsp_valid_o,
    input  logic                            rsp_ready_i,
    output rsp_flit_t                       rsp_o,
    output logic                            tx_dat_valid_o,
    input  logic                            tx_dat_ready_i,
    output dat_flit_t                       tx_dat_o
);


  typedef logic [ChiEntryW-1:0] index_t;

  typedef struct packed {
    index_t                 entry;
    logic [ChiRespErrW-1:0] resp_err;
    logic                   report;
  } late_t;

  logic                                early_valid;
  index_t                              early_head;
  logic                                early_pop;
  logic                                late_queued;
  late_t                               late_head;
  logic                                late_valid;
  logic                                late_pop;
  logic                                data_queued;
  cmg_chi_done_t                       data_head;
  logic                                data_valid;
  logic                                data_pop;
  logic                                late_push;
  logic                                data_push;
  logic                                pick_late;
  logic           [ChiEntryCountW-1:0] errors_now;
  logic           [ChiEntryCountW-1:0] errors_due;
  logic           [ChiEntryCountW-1:0] error_backlog_q;
  logic                                pick_late_q;
  logic                                presented_q;
  logic                                turn_late_q;
  logic                                rsp_taken;
  logic                                dat_taken;
  logic           [               2:0] late_sent_q;
  logic           [               2:0] late_left;
  logic           [               2:0] late_now;
  logic                                late_last;
  logic                                data_index_q;
  logic                                data_last;
  // entry views, each reading the fields of its own flit
  /* verilator lint_off UNUSEDSIGNAL */
  cmg_chi_entry_t                      early_entry;
  cmg_chi_entry_t                      late_entry;
  cmg_chi_entry_t                      data_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [               2:0] room;

  // completions go to the data queue when the request returns data
  assign data_push = done_valid_i && entries_i[done_i.entry].data_out != '0;
  assign late_push = done_valid_i && entries_i[done_i.entry].data_out == '0;

  cmg_fifo #(
      .Depth (Entries),
      .data_t(index_t)
  ) u_early (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (alloc_i && alloc_entry_i.early),
      .in_ready_o (room[0]),
      .in_data_i  (alloc_index_i),
      .out_valid_o(early_valid),
      .out_ready_i(early_pop),
      .out_data_o (early_head),
      .count_o    ()
  );

  cmg_fifo #(
      .Depth (Entries),
      .data_t(late_t)
  ) u_late (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (late_push),
      .in_ready_o (room[1]),
      .in_data_i  ('{entry: done_i.entry, resp_err: done_i.resp_err, report: done_i.report}),
      .out_valid_o(late_queued),
      .out_ready_i(late_pop),
      .out_data_o (late_head),
      .count_o    ()
  );

  cmg_fifo #(
      .Depth (Entries),
      .data_t(cmg_chi_done_t)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (data_push),
      .in_ready_o (room[2]),
      .in_data_i  (done_i),
      .out_valid_o(data_queued),
      .out_ready_i(data_pop),
      .out_data_o (data_head),
      .count_o    ()
  );

  assign early_entry = entries_i[early_head];
  assign late_entry  = entries_i[late_head.entry];
  assign data_entry  = entries_i[data_head.entry];

  // a completion waits behind its own DBIDResp or ReadReceipt
  assign late_valid  = late_queued && !early_owed_i[late_head.entry];
  assign data_valid  = data_queued && !early_owed_i[data_head.entry];

  // TXRSP takes the two queues in turn, and keeps a presented flit until it is taken
  always_comb begin
    if (presented_q) begin
      pick_late = pick_late_q;
    end else if (early_valid && late_valid) begin
      pick_late = turn_late_q;
    end else begin
      pick_late = late_valid;
    end
  end

  assign rsp_valid_o = early_valid || late_valid;
  assign rsp_taken = rsp_valid_o && rsp_ready_i;
  assign early_pop = rsp_taken && !pick_late;
  assign late_left = late_entry.late & ~late_sent_q;
  assign late_now = late_left & -late_left;
  assign late_last = late_left == late_now;
  assign late_pop = rsp_taken && pick_late && late_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      presented_q <= 1'b0;
      pick_late_q <= 1'b0;
      turn_late_q <= 1'b0;
      late_sent_q <= '0;
    end else if (clear_i) begin
      presented_q <= 1'b0;
      pick_late_q <= 1'b0;
      turn_late_q <= 1'b0;
      late_sent_q <= '0;
    end else begin
      presented_q <= rsp_valid_o && !rsp_ready_i;
      pick_late_q <= pick_late;
      if (rsp_taken) begin
        turn_late_q <= !pick_late;
      end
      if (rsp_taken && pick_late) begin
        late_sent_q <= late_last ? '0 : late_sent_q | late_now;
      end
    end
  end

  always_comb begin
    rsp_o = '0;
    rsp_o.src_id = node_id_i;
    if (pick_late) begin
      rsp_o.qos = late_entry.qos;
      rsp_o.trace_tag = late_entry.trace_tag;
      rsp_o.resp_err = late_head.resp_err;
      if (late_now[ChiLatePersist]) begin
        rsp_o.opcode = RspPersist;
        rsp_o.tgt_id = late_entry.return_nid;
        rsp_o.dbid   = {4'b0, late_entry.pgroup_id};
      end else begin
        rsp_o.opcode = late_now[ChiLateComp] ? RspComp : RspCompCMO;
        rsp_o.tgt_id = late_entry.src_id;
        rsp_o.txn_id = late_entry.txn_id;
        rsp_o.dbid   = ChiTxnIdW'(late_head.entry);
      end
    end else begin
      rsp_o.qos = early_entry.qos;
      rsp_o.trace_tag = early_entry.trace_tag;
      rsp_o.tgt_id = early_entry.src_id;
      rsp_o.txn_id = early_entry.txn_id;
      if (early_entry.receipt) begin
        rsp_o.opcode = RspReadReceipt;
      end else begin
        rsp_o.opcode = RspDBIDResp;
        rsp_o.dbid   = ChiTxnIdW'(early_head);
        if (early_entry.direct) begin
          rsp_o.tgt_id = early_entry.return_nid;
          rsp_o.txn_id = early_entry.return_txn_id;
        end
      end
    end
  end

  // TXDAT, two flits in a row for a line
  assign tx_dat_valid_o = data_valid;
  assign dat_taken = tx_dat_valid_o && tx_dat_ready_i;
  assign data_last = data_entry.data_out == 2'd1 || data_index_q;
  assign data_pop = dat_taken && data_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_index_q <= 1'b0;
    end else if (clear_i) begin
      data_index_q <= 1'b0;
    end else if (dat_taken) begin
      data_index_q <= !data_last;
    end
  end

  always_comb begin
    logic [4:0] bytes_log;
    logic [4:0] offset;
    logic [ChiWordW-1:0] value;
    tx_dat_o = '0;
    tx_dat_o.qos = data_entry.qos;
    tx_dat_o.tgt_id = data_entry.return_nid;
    tx_dat_o.src_id = node_id_i;
    tx_dat_o.txn_id = data_entry.return_txn_id;
    tx_dat_o.home_nid = data_entry.src_id;
    tx_dat_o.opcode = data_entry.data_sep ? DatDataSepResp : DatCompData;
    tx_dat_o.resp_err = data_head.resp_err;
    tx_dat_o.resp = data_entry.data_read ? RespUniqueClean : RespInvalid;
    tx_dat_o.dbid = data_entry.txn_id;
    tx_dat_o.ccid = data_entry.addr[5:4];
    tx_dat_o.data_id = data_entry.data_out == 2'd2 ? {data_index_q, 1'b0} :
        {data_entry.addr[5], 1'b0};
    tx_dat_o.trace_tag = data_entry.trace_tag;
    tx_dat_o.be = '1;

    // the returned bytes go back to the lanes of Addr
    if (data_entry.kind == ChiKindCompare) begin
      bytes_log = 5'(data_entry.size) - 5'd1;
    end else if (data_entry.kind == ChiKindAtomic) begin
      bytes_log = 5'(data_entry.size);
    end else begin
      bytes_log = 5'd3;
    end
    offset = data_entry.addr[4:0] & ~((5'd1 << bytes_log) - 5'd1);
    value = bytes_log == 5'd2 ? {32'b0, data_head.value[31:0]} : data_head.value;
    tx_dat_o.data = ChiDataW'(value) << (8 * offset);
    if (data_head.poison) begin
      tx_dat_o.poison[data_entry.addr[4:3]] = 1'b1;
    end
  end

  // releases and the error strobe
  assign early_sent_o = early_pop;
  assign early_index_o = early_head;
  assign rsp_release_o = late_pop;
  assign rsp_release_index_o = late_head.entry;
  assign dat_release_o = data_pop;
  assign dat_release_index_o = data_head.entry;

  // A Comp and a CompData can both report an error in one cycle, so the second strobe
  // waits in a backlog count to keep the CHI error counter exact.
  assign errors_now = ChiEntryCountW'(late_pop && late_head.report) +
      ChiEntryCountW'(data_pop && data_head.report);
  assign errors_due = error_backlog_q + errors_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_o <= 1'b0;
      error_backlog_q <= '0;
    end else if (clear_i) begin
      error_o <= 1'b0;
      error_backlog_q <= '0;
    end else begin
      error_o <= errors_due != '0;
      error_backlog_q <= errors_due - ChiEntryCountW'(errors_due != '0);
    end
  end

  assign owed_o = early_valid || late_queued || data_queued;

  // assertions
`ifndef SYNTHESIS
  logic [Entries-1:0] completing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      completing_q <= '0;
    end else if (clear_i) begin
      completing_q <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (late_pop && late_head.entry == index_t'(entry) ||
            data_pop && data_head.entry == index_t'(entry)) begin
          completing_q[entry] <= 1'b0;
        end
        if (done_valid_i && done_i.entry == index_t'(entry)) begin
          completing_q[entry] <= 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   errors_due >= error_backlog_q &&
                   error_backlog_q <= ChiEntryCountW'(Entries))
  else $error("CHI error backlog of %0d strobes overflowed", error_backlog_q);

  // Each queue is as deep as the tracker, so it may fill while the link withholds
  // credits. Only a push into a full queue or a pop from an empty one is a fault.
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   alloc_i && alloc_entry_i.early |-> room[0])
  else $error("DBIDResp or ReadReceipt of entry %0d pushed into a full queue", alloc_index_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) late_push |-> room[1])
  else $error("completion of entry %0d pushed into a full TXRSP queue", done_i.entry);

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) data_push |-> room[2])
  else $error("completion of entry %0d pushed into a full TXDAT queue", done_i.entry);

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   (!early_pop || early_valid) && (!late_pop || late_queued) &&
                   (!data_pop || data_queued))
  else $error("response queue popped while empty");

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   done_valid_i |-> !completing_q[done_i.entry])
  else $error("second completion for entry %0d", done_i.entry);

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ))
  else $error("TXRSP flit changed before the link took it");

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   tx_dat_valid_o && !tx_dat_ready_i |=> tx_dat_valid_o && $stable(
      tx_dat_o
  ))
  else $error("TXDAT flit changed before the link took it");

  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   late_pop |-> !early_owed_i[late_head.entry])
  else $error("completion of entry %0d sent before its DBIDResp or ReadReceipt", late_head.entry);
`endif

endmodule

module tb_top #(
    parameter bit Large   = 1'b0,
    parameter bit Reduced = 1'b0
);
  import cmg_pkg::*;
  import cmg_chi_partner_pkg::*;

  localparam cmg_cfg_t Cfg = Large ? CmgCfgLarge : Reduced ? CmgCfgReduced : CmgCfgSmall;
  localparam int unsigned NumTiles = Cfg.num_tiles;
  localparam int unsigned NumSlices = Cfg.num_slices;

  typedef struct {
    int unsigned         number;
    bit                  write;
    logic [AxiIdW-1:0]   id;
    logic [AxiAddrW-1:0] addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic [AxiDataW-1:0] data[$];
    logic [AxiStrbW-1:0] strb[$];
  } axi_op_t;

  typedef struct {
    logic [1:0]          resp;
    bit                  aborted;
    logic [AxiDataW-1:0] data[$];
    longint unsigned     addr_cycle;
    longint unsigned     w_last_cycle;
    longint unsigned     r_first_valid_cycle;
    longint unsigned     done_cycle;
  } axi_result_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic tile_rst_n[NumTiles] = '{default: 1'b1};
  longint unsigned cycle = 0;

  cmg_axi_req_t axi_req[NumTiles];
  cmg_axi_rsp_t axi_rsp[NumTiles];
  logic wait_req[NumTiles];
  logic wait_ack[NumTiles];
  logic wake[NumTiles];
  logic irq[NumTiles];
  logic frozen[NumTiles];
  cmg_apb_req_t apb_req;
  cmg_apb_rsp_t apb_rsp;

  // CHI port pins of every slice
  logic chi_rst_n[NumSlices] = '{default: 1'b1};
  logic [cmg_chi_pkg::ChiNodeIdW-1:0] chi_node_id[NumSlices];
  logic chi_rxreq_flitpend[NumSlices];
  logic chi_rxreq_flitv[NumSlices];
  cmg_chi_pkg::cmg_chi_req_flit_t chi_rxreq_flit[NumSlices];
  logic chi_rxreq_lcrdv[NumSlices];
  logic chi_rxdat_flitpend[NumSlices];
  logic chi_rxdat_flitv[NumSlices];
  cmg_chi_pkg::cmg_chi_dat_flit_t chi_rxdat_flit[NumSlices];
  logic chi_rxdat_lcrdv[NumSlices];
  logic chi_txrsp_flitpend[NumSlices];
  logic chi_txrsp_flitv[NumSlices];
  cmg_chi_pkg::cmg_chi_rsp_flit_t chi_txrsp_flit[NumSlices];
  logic chi_txrsp_lcrdv[NumSlices];
  logic chi_txdat_flitpend[NumSlices];
  logic chi_txdat_flitv[NumSlices];
  cmg_chi_pkg::cmg_chi_dat_flit_t chi_txdat_flit[NumSlices];
  logic chi_txdat_lcrdv[NumSlices];
  logic chi_rxlinkactivereq[NumSlices];
  logic chi_rxlinkactiveack[NumSlices];
  logic chi_txlinkactivereq[NumSlices];
  logic chi_txlinkactiveack[NumSlices];
  logic chi_rxsactive[NumSlices];
  logic chi_txsactive[NumSlices];

  string test_name = "top_csr_access";
  int unsigned seed = 1;
  longint unsigned max_cycles = 200000;
  int unsigned test_errors = 0;

  // tile requests handed to the per-tile masters
  axi_op_t op_queue[NumTiles][$];
  axi_result_t results[int unsigned];
  int unsigned next_op = 1;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // design
  if (Large) begin : g_large
    cmg_large u_dut (
        .clk_i(clk),
        .rst_ni(rst_n),
        .tile_rst_ni(tile_rst_n),
        .axi_req_i(axi_req),
        .axi_rsp_o(axi_rsp),
        .wait_req_o(wait_req),
        .wait_ack_i(wait_ack),
        .wake_o(wake),
        .irq_o(irq),
        .apb_req_i(apb_req),
        .apb_rsp_o(apb_rsp),
        .chi_rst_ni(chi_rst_n),
        .chi_node_id_i(chi_node_id),
        .chi_rxreq_flitpend_i(chi_rxreq_flitpend),
        .chi_rxreq_flitv_i(chi_rxreq_flitv),
        .chi_rxreq_flit_i(chi_rxreq_flit),
        .chi_rxreq_lcrdv_o(chi_rxreq_lcrdv),
        .chi_rxdat_flitpend_i(chi_rxdat_flitpend),
        .chi_rxdat_flitv_i(chi_rxdat_flitv),
        .chi_rxdat_flit_i(chi_rxdat_flit),
        .chi_rxdat_lcrdv_o(chi_rxdat_lcrdv),
        .chi_txrsp_flitpend_o(chi_txrsp_flitpend),
        .chi_txrsp_flitv_o(chi_txrsp_flitv),
        .chi_txrsp_flit_o(chi_txrsp_flit),
        .chi_txrsp_lcrdv_i(chi_txrsp_lcrdv),
        .chi_txdat_flitpend_o(chi_txdat_flitpend),
        .chi_txdat_flitv_o(chi_txdat_flitv),
        .chi_txdat_flit_o(chi_txdat_flit),
        .chi_txdat_lcrdv_i(chi_txdat_lcrdv),
        .chi_rxlinkactivereq_i(chi_rxlinkactivereq),
        .chi_rxlinkactiveack_o(chi_rxlinkactiveack),
        .chi_txlinkactivereq_o(chi_txlinkactivereq),
        .chi_txlinkactiveack_i(chi_txlinkactiveack),
        .chi_rxsactive_i(chi_rxsactive),
        .chi_txsactive_o(chi_txsactive)
    );
  end else if (Reduced) begin : g_reduced
    cmg_top #(
        .Cfg(CmgCfgReduced),
        .axi_req_t(cmg_axi_req_t),
        .axi_rsp_t(cmg_axi_rsp_t),
        .apb_req_t(cmg_apb_req_t),
        .apb_rsp_t(cmg_apb_rsp_t)
    ) u_dut (
        .clk_i(clk),
        .rst_ni(rst_n),
        .tile_rst_ni(tile_rst_n),
        .axi_req_i(axi_req),
        .axi_rsp_o(axi_rsp),
        .wait_req_o(wait_req),
        .wait_ack_i(wait_ack),
        .wake_o(wake),
        .irq_o(irq),
        .apb_req_i(apb_req),
        .apb_rsp_o(apb_rsp),
        .chi_rst_ni(chi_rst_n),
        .chi_node_id_i(chi_node_id),
        .chi_rxreq_flitpend_i(chi_rxreq_flitpend),
        .chi_rxreq_flitv_i(chi_rxreq_flitv),
        .chi_rxreq_flit_i(chi_rxreq_flit),
        .chi_rxreq_lcrdv_o(chi_rxreq_lcrdv),
        .chi_rxdat_flitpend_i(chi_rxdat_flitpend),
        .chi_rxdat_flitv_i(chi_rxdat_flitv),
        .chi_rxdat_flit_i(chi_rxdat_flit),
        .chi_rxdat_lcrdv_o(chi_rxdat_lcrdv),
        .chi_txrsp_flitpend_o(chi_txrsp_flitpend),
        .chi_txrsp_flitv_o(chi_txrsp_flitv),
        .chi_txrsp_flit_o(chi_txrsp_flit),
        .chi_txrsp_lcrdv_i(chi_txrsp_lcrdv),
        .chi_txdat_flitpend_o(chi_txdat_flitpend),
        .chi_txdat_flitv_o(chi_txdat_flitv),
        .chi_txdat_flit_o(chi_txdat_flit),
        .chi_txdat_lcrdv_i(chi_txdat_lcrdv),
        .chi_rxlinkactivereq_i(chi_rxlinkactivereq),
        .chi_rxlinkactiveack_o(chi_rxlinkactiveack),
        .chi_txlinkactivereq_o(chi_txlinkactivereq),
        .chi_txlinkactiveack_i(chi_txlinkactiveack),
        .chi_rxsactive_i(chi_rxsactive),
        .chi_txsactive_o(chi_txsactive)
    );
  end else begin : g_small
    cmg_small u_dut (
        .clk_i(clk),
        .rst_ni(rst_n),
        .tile_rst_ni(tile_rst_n),
        .axi_req_i(axi_req),
        .axi_rsp_o(axi_rsp),
        .wait_req_o(wait_req),
        .wait_ack_i(wait_ack),
        .wake_o(wake),
        .irq_o(irq),
        .apb_req_i(apb_req),
        .apb_rsp_o(apb_rsp),
        .chi_rst_ni(chi_rst_n),
        .chi_node_id_i(chi_node_id),
        .chi_rxreq_flitpend_i(chi_rxreq_flitpend),
        .chi_rxreq_flitv_i(chi_rxreq_flitv),
        .chi_rxreq_flit_i(chi_rxreq_flit),
        .chi_rxreq_lcrdv_o(chi_rxreq_lcrdv),
        .chi_rxdat_flitpend_i(chi_rxdat_flitpend),
        .chi_rxdat_flitv_i(chi_rxdat_flitv),
        .chi_rxdat_flit_i(chi_rxdat_flit),
        .chi_rxdat_lcrdv_o(chi_rxdat_lcrdv),
        .chi_txrsp_flitpend_o(chi_txrsp_flitpend),
        .chi_txrsp_flitv_o(chi_txrsp_flitv),
        .chi_txrsp_flit_o(chi_txrsp_flit),
        .chi_txrsp_lcrdv_i(chi_txrsp_lcrdv),
        .chi_txdat_flitpend_o(chi_txdat_flitpend),
        .chi_txdat_flitv_o(chi_txdat_flitv),
        .chi_txdat_flit_o(chi_txdat_flit),
        .chi_txdat_lcrdv_i(chi_txdat_lcrdv),
        .chi_rxlinkactivereq_i(chi_rxlinkactivereq),
        .chi_rxlinkactiveack_o(chi_rxlinkactiveack),
        .chi_txlinkactivereq_o(chi_txlinkactivereq),
        .chi_txlinkactiveack_i(chi_txlinkactiveack),
        .chi_rxsactive_i(chi_rxsactive),
        .chi_txsactive_o(chi_txsactive)
    );
  end

  // cores and clock controllers
  for (genvar t = 0; t < NumTiles; t++) begin : g_tile
    logic core_rst_n;
    int unsigned reads_open;
    int unsigned reads_done;
    int unsigned open_numbers[$];
    int unsigned open_tickets[$];
    int unsigned done_seen = 0;

    assign core_rst_n = rst_n && tile_rst_n[t];

    cmg_axi_master u_core (
        .clk_i(clk),
        .rst_ni(core_rst_n),
        .frozen_i(frozen[t]),
        .axi_req_o(axi_req[t]),
        .axi_rsp_i(axi_rsp[t]),
        .reads_open_o(reads_open),
        .reads_done_o(reads_done)
    );

    cmg_clk_ctrl u_ctrl (
        .clk_i(clk),
        .rst_ni(rst_n),
        .tile_rst_ni(tile_rst_n[t]),
        .wait_req_i(wait_req[t]),
        .wake_i(wake[t]),
        .wait_ack_o(wait_ack[t]),
        .frozen_o(frozen[t]),
        .axi_req_i(axi_req[t]),
        .axi_rsp_i(axi_rsp[t]),
        .reads_open_i(reads_open),
        .reads_done_i(reads_done)
    );

    // hand queued requests to the master and collect what it finished
    always @(posedge clk) begin
      while (op_queue[t].size() != 0) begin
        axi_op_t op;
        op = op_queue[t].pop_front();
        open_numbers.push_back(op.number);
        if (op.write) begin
          open_tickets.push_back(u_core.write_start(
                                 op.id, op.addr, op.len, op.size, op.burst, op.data, op.strb));
        end else begin
          open_tickets.push_back(u_core.read_start(op.id, op.addr, op.len, op.size, op.burst));
        end
      end

      // done never shrinks, so a scan is needed only after it grew
      if (u_core.done.size() != done_seen) begin
        done_seen = u_core.done.size();
        for (int i = open_tickets.size() - 1; i >= 0; i--) begin
          int unsigned ticket;
          ticket = open_tickets[i];
          if (u_core.done.exists(ticket)) begin
            axi_result_t result;
            result.data.delete();
            result.aborted = u_core.aborted[ticket];
            result.resp = u_core.resp.exists(ticket) ? u_core.resp[ticket] : 2'bxx;
            if (u_core.rdata.exists(ticket)) result.data = u_core.rdata[ticket];
            result.addr_cycle = u_core.addr_cycle.exists(ticket) ? u_core.addr_cycle[ticket] : 0;
            result.w_last_cycle = u_core.w_last_cycle.exists(ticket) ? u_core.w_last_cycle[ticket] :
                0;
            result.r_first_valid_cycle = u_core.r_first_valid_cycle.exists(ticket) ?
                u_core.r_first_valid_cycle[ticket] : 0;
            result.done_cycle = u_core.done_cycle[ticket];
            results[open_numbers[i]] = result;
            open_numbers.delete(i);
            open_tickets.delete(i);
          end
        end
      end
    end
  end

  cmg_apb_master u_apb (
      .clk_i(clk),
      .rst_ni(rst_n),
      .apb_req_o(apb_req),
      .apb_rsp_i(apb_rsp)
  );

  cmg_ref_model #(
      .Cfg(Cfg)
  ) u_model (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tile_rst_ni(tile_rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_i(axi_rsp),
      .apb_req_i(apb_req),
      .apb_rsp_i(apb_rsp)
  );

  // The port's outputs hold power-up values until the first clock edge in reset, as for
  // rst_ni, so they are checked from the second edge and the partners join one cycle late.
  logic chi_reset_seen[NumSlices] = '{default: 1'b0};
  logic chi_power_up = 1'b1;
  logic chi_partner_rst_n[NumSlices];
  always @(negedge clk) chi_power_up <= 1'b0;
  for (genvar s = 0; s < NumSlices; s++) begin : g_chi_rst
    assign chi_partner_rst_n[s] = chi_rst_n[s] || chi_power_up;
  end

  // CHI partners, one per slice
  typedef struct {
    int unsigned                       number;
    cmg_chi_partner_pkg::chi_request_t request;
  } chi_post_t;

  chi_post_t chi_queue[NumSlices][$];
  cmg_chi_partner_pkg::chi_record_t chi_results[int unsigned];
  int unsigned next_chi = 1;
  bit chi_deactivate[NumSlices] = '{default: 1'b0};

  // partner knobs, copied into every partner each cycle
  int unsigned chi_knob_turnaround_min[NumSlices] = '{default: 1};
  int unsigned chi_knob_turnaround_max[NumSlices] = '{default: 1};
  bit chi_knob_withhold_rsp[NumSlices] = '{default: 1'b0};
  bit chi_knob_withhold_dat[NumSlices] = '{default: 1'b0};
  int unsigned chi_knob_credit_stall[NumSlices] = '{default: 0};
  int unsigned chi_knob_req_gap[NumSlices] = '{default: 0};
  int unsigned chi_knob_dat_gap[NumSlices] = '{default: 0};
  int unsigned chi_knob_handshake_delay[NumSlices] = '{default: 0};
  bit chi_knob_tx_hold[NumSlices] = '{default: 1'b0};
  int unsigned chi_knob_deact[NumSlices] = '{default: 0};

  // partner state, copied out because generate blocks need constant indices
  int unsigned chi_partner_errors[NumSlices] = '{default: 0};
  bit chi_partner_busy[NumSlices] = '{default: 1'b0};
  bit chi_link_running[NumSlices] = '{default: 1'b0};
  bit chi_link_stopped[NumSlices] = '{default: 1'b1};
  int unsigned chi_partner_aborted[NumSlices] = '{default: 0};

  for (genvar s = 0; s < NumSlices; s++) begin : g_chi
    int unsigned open_numbers[$];
    int unsigned open_tickets[$];

    assign chi_node_id[s] = 11'h020 + s;

    cmg_chi_partner u_partner (
        .clk_i(clk),
        .chi_rst_ni(chi_partner_rst_n[s]),
        .txsactive_o(chi_rxsactive[s]),
        .rxsactive_i(chi_txsactive[s]),
        .txlinkactivereq_o(chi_rxlinkactivereq[s]),
        .txlinkactiveack_i(chi_rxlinkactiveack[s]),
        .rxlinkactivereq_i(chi_txlinkactivereq[s]),
        .rxlinkactiveack_o(chi_txlinkactiveack[s]),
        .txreqflitpend_o(chi_rxreq_flitpend[s]),
        .txreqflitv_o(chi_rxreq_flitv[s]),
        .txreqflit_o(chi_rxreq_flit[s]),
        .txreqlcrdv_i(chi_rxreq_lcrdv[s]),
        .txdatflitpend_o(chi_rxdat_flitpend[s]),
        .txdatflitv_o(chi_rxdat_flitv[s]),
        .txdatflit_o(chi_rxdat_flit[s]),
        .txdatlcrdv_i(chi_rxdat_lcrdv[s]),
        .rxrspflitpend_i(chi_txrsp_flitpend[s]),
        .rxrspflitv_i(chi_txrsp_flitv[s]),
        .rxrspflit_i(chi_txrsp_flit[s]),
        .rxrsplcrdv_o(chi_txrsp_lcrdv[s]),
        .rxdatflitpend_i(chi_txdat_flitpend[s]),
        .rxdatflitv_i(chi_txdat_flitv[s]),
        .rxdatflit_i(chi_txdat_flit[s]),
        .rxdatlcrdv_o(chi_txdat_lcrdv[s])
    );

    initial begin
      u_partner.port_nid = 11'h020 + s;
      u_model.chi_set_node(s, 11'h020 + s);
    end

    // hand queued requests to the partner and collect what it finished
    always @(posedge clk) begin
      u_partner.turnaround_min = chi_knob_turnaround_min[s];
      u_partner.turnaround_max = chi_knob_turnaround_max[s];
      u_partner.withhold_rsp = chi_knob_withhold_rsp[s];
      u_partner.withhold_dat = chi_knob_withhold_dat[s];
      u_partner.credit_stall_percent = chi_knob_credit_stall[s];
      u_partner.req_gap_max = chi_knob_req_gap[s];
      u_partner.dat_gap_max = chi_knob_dat_gap[s];
      u_partner.handshake_delay_max = chi_knob_handshake_delay[s];
      u_partner.tx_hold = chi_knob_tx_hold[s];
      u_partner.deact_per_mille = chi_knob_deact[s];
      if (chi_deactivate[s]) begin
        u_partner.tx_deactivate();
        chi_deactivate[s] = 1'b0;
      end

      while (chi_queue[s].size() != 0) begin
        chi_post_t item;
        item = chi_queue[s].pop_front();
        open_numbers.push_back(item.number);
        open_tickets.push_back(u_partner.start(item.request));
      end

      for (int i = open_tickets.size() - 1; i >= 0; i--) begin
        if (u_partner.records[open_tickets[i]].done) begin
          chi_results[open_numbers[i]] = u_partner.records[open_tickets[i]];
          open_numbers.delete(i);
          open_tickets.delete(i);
        end
      end

      chi_partner_errors[s] <= u_partner.violations + u_partner.usage_errors;
      chi_partner_busy[s] <= u_partner.work_pending() || open_tickets.size() != 0 ||
          chi_queue[s].size() != 0;
      chi_link_running[s] <= u_partner.link_running();
      chi_link_stopped[s] <= u_partner.link_stopped();
      chi_partner_aborted[s] <= u_partner.aborted_count;
    end
  end

  // every flit to the model, responses first because a freed entry can be taken in the same cycle
  always @(posedge clk) begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (!chi_rst_n[s]) begin
        u_model.chi_port_reset(s);
        // flit payloads are left out, because the port holds them and only FLITV qualifies them
        if (chi_reset_seen[s] && {chi_rxreq_lcrdv[s], chi_rxdat_lcrdv[s], chi_txrsp_flitpend[s],
                                  chi_txrsp_flitv[s], chi_txdat_flitpend[s], chi_txdat_flitv[s],
                                  chi_rxlinkactiveack[s], chi_txlinkactivereq[s],
                                  chi_txsactive[s]} != '0) begin
          error($sformatf(
                {
                  "slice %0d CHI outputs during chi_rst_ni: LCRDV %b%b FLITPEND %b%b ",
                  "FLITV %b%b LINKACTIVE %b%b SACTIVE %b"
                },
                s,
                chi_rxreq_lcrdv[s],
                chi_rxdat_lcrdv[s],
                chi_txrsp_flitpend[s],
                chi_txdat_flitpend[s],
                chi_txrsp_flitv[s],
                chi_txdat_flitv[s],
                chi_rxlinkactiveack[s],
                chi_txlinkactivereq[s],
                chi_txsactive[s]
                ));
        end
        chi_reset_seen[s] <= 1'b1;
        continue;
      end
      chi_reset_seen[s] <= 1'b0;
      if (chi_txrsp_flitv[s]) u_model.chi_txrsp(s, chi_txrsp_flit[s]);
      if (chi_txdat_flitv[s]) u_model.chi_txdat(s, chi_txdat_flit[s]);
      if (chi_rxdat_flitv[s]) u_model.chi_rxdat(s, chi_rxdat_flit[s]);
      if (chi_rxreq_flitv[s]) u_model.chi_rxreq(s, chi_rxreq_flit[s]);
    end
  end

  // cycles spent in tile reset, so that a thread can tell that a reset met its operation
  longint unsigned tile_reset_cycles[NumTiles] = '{default: 0};
  longint unsigned rst_cycles = 0;
  always @(posedge clk) begin
    for (int unsigned t = 0; t < NumTiles; t++) if (!tile_rst_n[t]) tile_reset_cycles[t]++;
    if (!rst_n) rst_cycles++;
  end

  function automatic longint unsigned reset_cycles_of(int unsigned t);
    return tile_reset_cycles[t] + rst_cycles;
  endfunction

  // outputs held low through reset
  logic reset_edge_seen = 1'b0;
  always @(posedge clk) begin
    reset_edge_seen <= !rst_n;
    if (!rst_n && reset_edge_seen) begin
      for (int unsigned t = 0; t < NumTiles; t++) begin
        if (wait_req[t] || wake[t] || irq[t]) begin
          error($sformatf(
                "tile %0d wait_req %0d wake %0d irq %0d during rst_ni",
                t,
                wait_req[t],
                wake[t],
                irq[t]
                ));
        end
      end
    end
  end

  // reporting

  function automatic void error(string message);
    test_errors++;
    $display("ERROR [%0d] %s", cycle, message);
  endfunction

  function automatic int unsigned total_errors();
    int unsigned sum = test_errors + u_model.errors;
    for (int unsigned t = 0; t < NumTiles; t++) begin
      sum += core_errors[t];
    end
    for (int unsigned s = 0; s < NumSlices; s++) begin
      sum += chi_partner_errors[s];
    end
    return sum;
  endfunction

  function automatic void finish();
    int unsigned count;
    count = total_errors();
    if (count != 0) begin
      $display("TEST FAILED: %s, %0d errors", test_name, count);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  endfunction

  function automatic void abort(string reason);
    u_model.dump();
    for (int unsigned t = 0; t < NumTiles; t++) begin
      $display("tile %0d: wait_req %0d wait_ack %0d wake %0d frozen %0d irq %0d", t, wait_req[t],
               wait_ack[t], wake[t], frozen[t], irq[t]);
    end
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1);
  endfunction

  // statistics copied out of the generate blocks, whose names need constant indices
  int unsigned core_errors[NumTiles];
  longint unsigned gated_cycles[NumTiles];
  int unsigned gate_entries[NumTiles];
  for (genvar t = 0; t < NumTiles; t++) begin : g_stats
    always @(posedge clk) begin
      core_errors[t]  <= g_tile[t].u_core.protocol_errors + g_tile[t].u_ctrl.violations;
      gated_cycles[t] <= g_tile[t].u_ctrl.gated_cycles;
      gate_entries[t] <= g_tile[t].u_ctrl.entries;
    end
  end

  // knobs of every core and controller, changed by tests through these arrays
  int unsigned knob_aw_delay[NumTiles];
  int unsigned knob_ar_delay[NumTiles];
  int unsigned knob_w_delay[NumTiles];
  int unsigned knob_b_stall[NumTiles];
  int unsigned knob_r_stall[NumTiles];
  bit knob_b_hold[NumTiles];
  bit knob_r_hold_high[NumTiles];
  bit knob_gate_enable[NumTiles];
  int unsigned knob_ack_min[NumTiles];
  int unsigned knob_ack_max[NumTiles];
  int unsigned knob_stop_min[NumTiles];
  int unsigned knob_stop_max[NumTiles];
  int unsigned knob_restart_max[NumTiles];
  int unsigned knob_drop_max[NumTiles];

  for (genvar t = 0; t < NumTiles; t++) begin : g_knobs
    always @(posedge clk) begin
      g_tile[t].u_core.aw_delay_max = knob_aw_delay[t];
      g_tile[t].u_core.ar_delay_max = knob_ar_delay[t];
      g_tile[t].u_core.w_delay_max = knob_w_delay[t];
      g_tile[t].u_core.b_stall_percent = knob_b_stall[t];
      g_tile[t].u_core.r_stall_percent = knob_r_stall[t];
      g_tile[t].u_core.b_ready_hold_low = knob_b_hold[t];
      g_tile[t].u_core.r_ready_hold_high = knob_r_hold_high[t];
      g_tile[t].u_ctrl.enable = knob_gate_enable[t];
      g_tile[t].u_ctrl.ack_latency_min = knob_ack_min[t];
      g_tile[t].u_ctrl.ack_latency_max = knob_ack_max[t];
      g_tile[t].u_ctrl.stop_latency_min = knob_stop_min[t];
      g_tile[t].u_ctrl.stop_latency_max = knob_stop_max[t];
      g_tile[t].u_ctrl.restart_latency_max = knob_restart_max[t];
      g_tile[t].u_ctrl.drop_latency_max = knob_drop_max[t];
    end
  end

  function automatic void set_traffic(int unsigned t, int unsigned delay, int unsigned stall);
    knob_aw_delay[t] = delay;
    knob_ar_delay[t] = delay;
    knob_w_delay[t]  = delay;
    knob_b_stall[t]  = stall;
    knob_r_stall[t]  = stall;
  endfunction

  function automatic void set_gate(int unsigned t, bit enable, int unsigned ack_min,
                                   int unsigned ack_max, int unsigned stop_min,
                                   int unsigned stop_max);
    knob_gate_enable[t] = enable;
    knob_ack_min[t] = ack_min;
    knob_ack_max[t] = ack_max;
    knob_stop_min[t] = stop_min;
    knob_stop_max[t] = stop_max;
  endfunction

  // AXI access by tile index

  function automatic int unsigned post(int unsigned t, bit write, logic [AxiAddrW-1:0] addr,
                                       logic [7:0] len, logic [2:0] size, logic [1:0] burst,
                                       logic [AxiDataW-1:0] data[$], logic [AxiStrbW-1:0] strb[$],
                                       logic [AxiIdW-1:0] id = 0);
    axi_op_t op;
    op.number = next_op++;
    op.write = write;
    op.id = id;
    op.addr = addr;
    op.len = len;
    op.size = size;
    op.burst = burst;
    op.data = data;
    op.strb = strb;
    op_queue[t].push_back(op);
    return op.number;
  endfunction

  function automatic int unsigned post_write(int unsigned t, logic [AxiAddrW-1:0] addr,
                                             logic [AxiDataW-1:0] data, logic [AxiIdW-1:0] id = 0);
    return post(t, 1'b1, addr, 8'd0, 3'd3, AxiBurstIncr, '{data}, '{8'hff}, id);
  endfunction

  function automatic int unsigned post_read(int unsigned t, logic [AxiAddrW-1:0] addr,
                                            logic [AxiIdW-1:0] id = 0);
    logic [AxiDataW-1:0] none[$];
    logic [AxiStrbW-1:0] no_strb[$];
    return post(t, 1'b0, addr, 8'd0, 3'd3, AxiBurstIncr, none, no_strb, id);
  endfunction

  task automatic wait_result(int unsigned number, output axi_result_t result);
    while (!results.exists(
        number
    )) begin
      @(posedge clk);
    end
    result = results[number];
  endtask

  task automatic axi_write(int unsigned t, logic [AxiAddrW-1:0] addr, logic [AxiDataW-1:0] data,
                           output logic [1:0] resp);
    axi_result_t result;
    wait_result(post_write(t, addr, data), result);
    resp = result.resp;
  endtask

  task automatic axi_read(int unsigned t, logic [AxiAddrW-1:0] addr,
                          output logic [AxiDataW-1:0] data, output logic [1:0] resp);
    axi_result_t result;
    wait_result(post_read(t, addr), result);
    data = result.data.size() != 0 ? result.data[0] : 'x;
    resp = result.resp;
  endtask

  function automatic logic [AxiAddrW-1:0] reg_addr(int unsigned w, logic [6:0] offset);
    return AxiAddrW'(w * WindowStride + offset);
  endfunction

  // window operations

  // A transfer cut by a reset has no response to check, and neither has one that a reset
  // met, because the master sends a write presented during the reset after it.
  task automatic launch(int unsigned t, int unsigned w, logic [6:0] offset,
                        logic [AxiDataW-1:0] data, input int expected = AxiRespOkay);
    axi_result_t result;
    logic [1:0] resp;
    longint unsigned resets = reset_cycles_of(t);
    wait_result(post_write(t, reg_addr(w, offset), data), result);
    resp = result.resp;
    if (!result.aborted && reset_cycles_of(t) == resets && expected >= 0 &&
        resp !== 2'(expected)) begin
      error(
          $sformatf(
          "tile %0d window %0d launch %0h answered %0d, expected %0d", t, w, offset, resp, expected
          ));
    end
  endtask

  task automatic read_status(int unsigned t, int unsigned w, output logic [5:0] status);
    logic [AxiDataW-1:0] data;
    logic [1:0] resp;
    axi_read(t, reg_addr(w, WinStatus), data, resp);
    status = data[5:0];
  endtask

  task automatic wait_window(int unsigned t, int unsigned w, output logic [5:0] status);
    logic [AxiDataW-1:0] data;
    logic [1:0] resp;
    axi_read(t, reg_addr(w, WinWait), data, resp);
    status = data[5:0];
  endtask

  // acquire and block until granted, returns the grant status
  task automatic acquire(int unsigned t, int unsigned w, logic [LockAddrW-1:0] lock,
                         output logic [5:0] status);
    launch(t, w, WinLockAcq, AxiDataW'(lock));
    do begin
      wait_window(t, w, status);
    end while (status[3:0] == StPending);
    if (status[3:0] != StOk || !status[5]) begin
      error($sformatf("tile %0d window %0d acquire of %0h ended with status %0h", t, w, lock, status
            ));
    end
  endtask

  task automatic lock_release(int unsigned t, int unsigned w, bit clear_poison = 1'b0);
    launch(t, w, WinLockRel, AxiDataW'(clear_poison));
  endtask

  // APB access

  task automatic csr_write(logic [ApbAddrW-1:0] addr, logic [31:0] data,
                           input bit expect_error = 1'b0, input logic [3:0] strb = 4'hf);
    logic slverr;
    u_apb.write(addr, data, strb, slverr);
    if (slverr != expect_error) begin
      error($sformatf("APB write %0h PSLVERR %0d", addr, slverr));
    end
  endtask

  task automatic csr_read(logic [ApbAddrW-1:0] addr, output logic [31:0] data);
    logic slverr;
    u_apb.read(addr, data, slverr);
  endtask

  // CHI access by slice, with requests built by any partner since the builders do not
  // depend on the slice

  logic [11:0] chi_txn_next = 12'h001;

  function automatic logic [11:0] chi_txn();
    chi_txn_next++;
    return chi_txn_next - 1;
  endfunction

  function automatic int unsigned chi_post(int unsigned s,
                                           cmg_chi_partner_pkg::chi_request_t request);
    chi_post_t item;
    item.number  = next_chi++;
    item.request = request;
    chi_queue[s].push_back(item);
    return item.number;
  endfunction

  task automatic chi_wait(int unsigned number, output cmg_chi_partner_pkg::chi_record_t record);
    while (!chi_results.exists(number)) @(posedge clk);
    record = chi_results[number];
  endtask

  task automatic chi_run(int unsigned s, cmg_chi_partner_pkg::chi_request_t request,
                         output cmg_chi_partner_pkg::chi_record_t record);
    chi_wait(chi_post(s, request), record);
  endtask

  // the value that an atomic or a read returned, in the request's endianness
  function automatic logic [63:0] chi_value(cmg_chi_partner_pkg::chi_record_t record);
    int unsigned bytes = cmg_chi_partner_pkg::size_bytes(record.request.size);
    if (record.request.opcode == cmg_chi_partner_pkg::ReqAtomicCompare) bytes = bytes / 2;
    return cmg_chi_partner_pkg::take_value(
        record.request.addr, bytes, record.request.endian, record.read_data[record.request.addr[5]]
    );
  endfunction

  // A PrefetchTgt brings the partner's transmit link up, the port's follows, and both then
  // stay up. It has no response and touches nothing.
  function automatic void chi_link_up(int unsigned s);
    void'(chi_post(s, g_chi[0].u_partner.new_request(cmg_chi_partner_pkg::ReqPrefetchTgt, chi_txn(),
                                                     '0, 3'd0)));
  endfunction

  task automatic chi_reset(int unsigned s, int unsigned length = 4);
    @(negedge clk);
    chi_rst_n[s] = 1'b0;
    repeat (length) @(posedge clk);
    @(negedge clk);
    chi_rst_n[s] = 1'b1;
  endtask

  // every partner idle, with no protocol violation, misuse or open transaction
  task automatic chi_final_check(int unsigned limit = 5000);
    bit busy;
    for (int unsigned i = 0; i < limit; i++) begin
      busy = 1'b0;
      for (int unsigned s = 0; s < NumSlices; s++) busy |= chi_partner_busy[s];
      if (!busy) break;
      @(posedge clk);
    end
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (chi_partner_busy[s]) error($sformatf("CHI partner %0d has open transactions", s));
    end
  endtask

  // placement and lock search

  function automatic int unsigned hops(int unsigned tile, int unsigned slice);
    cmg_node_t node;
    int tx = tile % Cfg.mesh_x;
    int ty = tile / Cfg.mesh_x;
    node = Cfg.slice_node[slice];
    return (tx > node.x ? tx - node.x : node.x - tx) + (ty > node.y ? ty - node.y : node.y - ty);
  endfunction

  function automatic int unsigned tile_hops(int unsigned a, int unsigned b);
    int ax = a % Cfg.mesh_x;
    int ay = a / Cfg.mesh_x;
    int bx = b % Cfg.mesh_x;
    int by = b / Cfg.mesh_x;
    return (ax > bx ? ax - bx : bx - ax) + (ay > by ? ay - by : by - ay);
  endfunction

  // the n-th lock address at or above base whose home is slice (and set, when set >= 0)
  function automatic logic [LockAddrW-1:0] find_lock(int unsigned slice, int set = -1,
                                                     int unsigned n = 0,
                                                     logic [LockAddrW-1:0] base = 40'h10_0000);
    logic [LockAddrW-1:0] a = base;
    forever begin
      if (u_model.lock_slice(a) == slice && (set < 0 || u_model.lock_set(a) == set)) begin
        if (n == 0) return a;
        n--;
      end
      a += 8;
    end
  endfunction

  function automatic int unsigned slice_of(logic [LockAddrW-1:0] lock);
    return u_model.lock_slice(lock);
  endfunction

  // the core clock of tile t must stop within the given cycles
  task automatic wait_frozen(int unsigned t, int unsigned limit = 500);
    for (int unsigned i = 0; i < limit; i++) begin
      if (frozen[t]) return;
      @(posedge clk);
    end
    error($sformatf("tile %0d not gated within %0d cycles of its WAIT read", t, limit));
  endtask

  // resets

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic system_reset(int unsigned length = 8);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (length) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    logic [31:0] data;
    int unsigned tries = 0;
    do begin
      csr_read(CsrInitStatus, data);
      tries++;
      if (tries > 4000) abort("INIT_STATUS never reached 3");
    end while (data[1:0] != 2'b11);
  endtask

  task automatic read_counter(int unsigned slice, logic [5:0] offset, output logic [31:0] value);
    csr_read(CsrSliceBase + slice * CsrSliceStride + offset, value);
  endtask

  // Every test file is read, and only the tests of the groups defined for the build are
  // called. Verilator drops a task that is never called, so one group per build keeps the
  // generated C++ small. With no group defined, every group is built.
`ifndef TOP_QLOCK
`ifndef TOP_RANGE
`ifndef TOP_AMO
`ifndef TOP_MIXED
  `define TOP_QLOCK
  `define TOP_RANGE
  `define TOP_AMO
  `define TOP_MIXED
`endif
`endif
`endif
`endif

  `include "tests/top_acquire_latency.svh"
  `include "tests/top_handoff_latency.svh"
  `include "tests/top_release_races_forward.svh"
  `include "tests/top_next_reuse_after_rel.svh"
  `include "tests/top_nack_full_set.svh"
  `include "tests/top_random_locks.svh"
  `include "tests/top_fairness.svh"
  `include "tests/top_gated_waiters.svh"
  `include "tests/top_rst_mid_traffic.svh"
  `include "tests/top_random_init.svh"
  `include "tests/top_csr_access.svh"
  `include "tests/top_tile_reset.svh"
  `include "tests/top_gate_entry_race.svh"
  `include "tests/top_interrupt_while_gated.svh"
  `include "tests/top_axi_other_transfer_open.svh"
  `include "tests/top_murphi.svh"
  `include "tests/top_range.svh"
  `include "tests/top_amo.svh"
  `include "tests/top_mixed.svh"
  `include "tests/top_lock_table.svh"
  `include "tests/top_probe_tests.svh"
  `include "tests/top_read_race.svh"
  `include "tests/top_rw_directed.svh"
  `include "tests/top_rw_latency.svh"
  `include "tests/top_rw_random.svh"
  `include "tests/top_murphi_rw.svh"
  `include "tests/top_chi.svh"
  `include "tests/top_chi_traffic.svh"
  `include "tests/top_chi_reset_sweep.svh"
  `include "tests/top_murphi_chi.svh"

  // Each group of tests runs in a process of its own, started once reset and the CHI links
  // are up. Verilator inlines every task that a process calls into one C++ function, and
  // gcc's time for that function grows faster than its size, so one process for all tests
  // took most of the build.
  localparam int unsigned GroupBasic = 1;
  localparam int unsigned GroupChi = 2;
  localparam int unsigned GroupChiTraffic = 3;
  localparam int unsigned GroupMurphiChi = 4;
  localparam int unsigned GroupRange = 5;
  localparam int unsigned GroupAmo = 6;
  localparam int unsigned GroupMixed = 7;
  localparam int unsigned GroupProbe = 8;
  localparam int unsigned GroupMurphi = 9;
  localparam int unsigned GroupRwDirected = 10;
  localparam int unsigned GroupRwLatency = 11;
  localparam int unsigned GroupRwRandom = 12;
  localparam int unsigned GroupMurphiRw = 13;

  int unsigned test_group = 0;
  bit test_over = 1'b0;

  function automatic bit basic_known(string name);
    case (name)
`ifdef TOP_QLOCK
"top_acquire_latency", "top_handoff_latency", "top_release_races_forward",
          "top_next_reuse_after_rel", "top_nack_full_set", "top_random_locks",
          "top_fairness_small", "top_fairness_large", "top_gated_waiters",
          "top_rst_mid_traffic", "top_random_init", "top_csr_access", "top_tile_reset_holding",
          "top_tile_reset_queued", "top_gate_entry_race", "top_interrupt_while_gated",
          "top_axi_other_transfer_open", "top_random_locks_reduced":
      return 1'b1;
`endif
      "top_read_race": return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // the first group that claims the name, 0 for none
  function automatic int unsigned group_of_test(string name);
    if (basic_known(name)) return GroupBasic;
    if (chi_known(name)) return GroupChi;
    if (chi_traffic_known(name)) return GroupChiTraffic;
    if (murphi_chi_known(name)) return GroupMurphiChi;
`ifdef TOP_RANGE
    if (range_known(name)) return GroupRange;
`endif
`ifdef TOP_AMO
    if (amo_known(name)) return GroupAmo;
`endif
`ifdef TOP_MIXED
    if (mixed_known(name)) return GroupMixed;
`endif
`ifdef TOP_QLOCK
    if (probe_known(name)) return GroupProbe;
    if (murphi_known(name)) return GroupMurphi;
    if (rw_directed_known(name)) return GroupRwDirected;
    if (rw_latency_known(name)) return GroupRwLatency;
    if (rw_random_known(name)) return GroupRwRandom;
    if (murphi_rw_known(name)) return GroupMurphiRw;
`endif
    return 0;
  endfunction

  initial begin
    wait (test_group == GroupBasic);
    case (test_name)
`ifdef TOP_QLOCK
"top_acquire_latency": test_acquire_latency();
      "top_handoff_latency": test_handoff_latency();
      "top_release_races_forward": test_release_races_forward();
      "top_next_reuse_after_rel": test_next_reuse_after_rel();
      "top_nack_full_set": test_nack_full_set();
      "top_random_locks": test_random_locks();
      "top_fairness_small", "top_fairness_large": test_fairness();
      "top_gated_waiters": test_gated_waiters();
      "top_rst_mid_traffic": test_rst_mid_traffic();
      "top_random_init": test_random_init();
      "top_csr_access": test_csr_access();
      "top_tile_reset_holding": test_tile_reset_holding();
      "top_tile_reset_queued": test_tile_reset_queued();
      "top_gate_entry_race": test_gate_entry_race();
      "top_interrupt_while_gated": test_interrupt_while_gated();
      "top_axi_other_transfer_open": test_axi_other_transfer_open();
      "top_random_locks_reduced": test_random_locks_reduced();
`endif
      "top_read_race": test_read_race();
      default: ;
    endcase
    test_over = 1'b1;
  end

  initial begin
    wait (test_group == GroupChi);
    chi_test(test_name);
    test_over = 1'b1;
  end

  initial begin
    wait (test_group == GroupChiTraffic);
    chi_traffic_test(test_name);
    test_over = 1'b1;
  end

  initial begin
    wait (test_group == GroupMurphiChi);
    murphi_chi_test(test_name);
    test_over = 1'b1;
  end

`ifdef TOP_RANGE
  initial begin
    wait (test_group == GroupRange);
    range_test(test_name);
    test_over = 1'b1;
  end
`endif

`ifdef TOP_AMO
  initial begin
    wait (test_group == GroupAmo);
    amo_test(test_name);
    test_over = 1'b1;
  end
`endif

`ifdef TOP_MIXED
  initial begin
    wait (test_group == GroupMixed);
    mixed_test(test_name);
    test_over = 1'b1;
  end
`endif

`ifdef TOP_QLOCK
  initial begin
    wait (test_group == GroupProbe);
    probe_test(test_name);
    test_over = 1'b1;
  end

  initial begin
    wait (test_group == GroupMurphi);
    murphi_test(test_name);
    test_over = 1'b1;
  end

  initial begin
    wait (test_group == GroupRwDirected);
    rw_directed_test(test_name);
    test_over = 1'b1;
  end

  initial begin
    wait (test_group == GroupRwLatency);
    rw_latency_test(test_name);
    test_over = 1'b1;
  end

  initial begin
    wait (test_group == GroupRwRandom);
    rw_random_test(test_name);
    test_over = 1'b1;
  end

  initial begin
    wait (test_group == GroupMurphiRw);
    murphi_rw_test(test_name);
    test_over = 1'b1;
  end
`endif

  // watchdog and error limit, kept out of the test process so that its wait fork only
  // waits for the test's own threads
  initial begin
    longint unsigned limit = 200000;
    void'($value$plusargs("max_cycles=%d", limit));
    while (cycle < limit) begin
      @(posedge clk);
      if (total_errors() >= 10) abort("too many errors");
    end
    abort($sformatf("watchdog at cycle %0d", cycle));
  end

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    apb_req = '0;
    for (int unsigned t = 0; t < NumTiles; t++) begin
      set_traffic(t, 0, 0);
      set_gate(t, 1'b1, 0, 3, 1, 3);
      knob_restart_max[t] = 2;
      knob_drop_max[t] = 2;
    end
    $display("test %s seed %0d tiles %0d", test_name, seed, NumTiles);

    // rst_ni is low before the first edge; flops behind the reset synchronizer get no reset
    // edge when it powers up at zero, so they hold random values until the first edge
    #1 rst_n = 1'b0;
    chi_rst_n = '{default: 1'b0};
    repeat (10) @(posedge clk);
`ifdef TOP_QLOCK
    murphi_pre_reset(test_name);
`endif
    @(negedge clk);
    rst_n = 1'b1;
    chi_rst_n = '{default: 1'b1};
    // the model's own initial block can run after the partners' and clear their node IDs
    for (int unsigned s = 0; s < NumSlices; s++) u_model.chi_set_node(s, 11'h020 + s);
    for (int unsigned s = 0; s < NumSlices; s++) chi_link_up(s);

    test_group = group_of_test(test_name);
    if (test_group == 0) abort("unknown test");
    wait (test_over);
    repeat (20) @(posedge clk);
    chi_final_check();
    finish();
  end

endmodule

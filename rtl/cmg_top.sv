module cmg_top #(
    parameter cmg_pkg::cmg_cfg_t Cfg = cmg_pkg::CmgCfgSmall,
    parameter type axi_req_t = cmg_pkg::cmg_axi_req_t,
    parameter type axi_rsp_t = cmg_pkg::cmg_axi_rsp_t,
    parameter type apb_req_t = cmg_pkg::cmg_apb_req_t,
    parameter type apb_rsp_t = cmg_pkg::cmg_apb_rsp_t,
    parameter type chi_req_flit_t = cmg_chi_pkg::cmg_chi_req_flit_t,
    parameter type chi_rsp_flit_t = cmg_chi_pkg::cmg_chi_rsp_flit_t,
    parameter type chi_dat_flit_t = cmg_chi_pkg::cmg_chi_dat_flit_t
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        tile_rst_ni          [ Cfg.num_tiles],
    input  axi_req_t                                    axi_req_i            [ Cfg.num_tiles],
    output axi_rsp_t                                    axi_rsp_o            [ Cfg.num_tiles],
    output logic                                        wait_req_o           [ Cfg.num_tiles],
    input  logic                                        wait_ack_i           [ Cfg.num_tiles],
    output logic                                        wake_o               [ Cfg.num_tiles],
    output logic                                        irq_o                [ Cfg.num_tiles],
    input  apb_req_t                                    apb_req_i,
    output apb_rsp_t                                    apb_rsp_o,
    // CHI completer port of each slice
    input  logic                                        chi_rst_ni           [Cfg.num_slices],
    input  logic          [cmg_chi_pkg::ChiNodeIdW-1:0] chi_node_id_i        [Cfg.num_slices],
    input  logic                                        chi_rxreq_flitpend_i [Cfg.num_slices],
    input  logic                                        chi_rxreq_flitv_i    [Cfg.num_slices],
    input  chi_req_flit_t                               chi_rxreq_flit_i     [Cfg.num_slices],
    output logic                                        chi_rxreq_lcrdv_o    [Cfg.num_slices],
    input  logic                                        chi_rxdat_flitpend_i [Cfg.num_slices],
    input  logic                                        chi_rxdat_flitv_i    [Cfg.num_slices],
    input  chi_dat_flit_t                               chi_rxdat_flit_i     [Cfg.num_slices],
    output logic                                        chi_rxdat_lcrdv_o    [Cfg.num_slices],
    output logic                                        chi_txrsp_flitpend_o [Cfg.num_slices],
    output logic                                        chi_txrsp_flitv_o    [Cfg.num_slices],
    output chi_rsp_flit_t                               chi_txrsp_flit_o     [Cfg.num_slices],
    input  logic                                        chi_txrsp_lcrdv_i    [Cfg.num_slices],
    output logic                                        chi_txdat_flitpend_o [Cfg.num_slices],
    output logic                                        chi_txdat_flitv_o    [Cfg.num_slices],
    output chi_dat_flit_t                               chi_txdat_flit_o     [Cfg.num_slices],
    input  logic                                        chi_txdat_lcrdv_i    [Cfg.num_slices],
    input  logic                                        chi_rxlinkactivereq_i[Cfg.num_slices],
    output logic                                        chi_rxlinkactiveack_o[Cfg.num_slices],
    output logic                                        chi_txlinkactivereq_o[Cfg.num_slices],
    input  logic                                        chi_txlinkactiveack_i[Cfg.num_slices],
    input  logic                                        chi_rxsactive_i      [Cfg.num_slices],
    output logic                                        chi_txsactive_o      [Cfg.num_slices]
);

  import cmg_pkg::*;

  localparam int unsigned NumTiles = Cfg.num_tiles;
  localparam int unsigned NumSlices = Cfg.num_slices;
  localparam int unsigned MeshX = Cfg.mesh_x;
  localparam int unsigned MeshY = Cfg.mesh_y;
  localparam int unsigned NumNodes = MeshX * MeshY;

  // router ports
  localparam int unsigned NumPorts = 5;
  localparam int unsigned PortLocal = 0;
  localparam int unsigned PortNorth = 1;
  localparam int unsigned PortEast = 2;
  localparam int unsigned PortSouth = 3;
  localparam int unsigned PortWest = 4;

  localparam cmg_csr_cfg_t CsrCfgReset = '{nack_backoff: NackBackoffReset, default: '0};

  // slice placed at a node, or -1
  function automatic int slice_at(cmg_node_t node);
    for (int unsigned s = 0; s < Cfg.num_slices; s++) begin
      if (Cfg.slice_node[s] == node) begin
        return int'(s);
      end
    end
    return -1;
  endfunction

  // subsystem reset
  logic rst_n;

  cmg_rst_sync #(
      .Stages(Cfg.reset_sync_stages)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // registers and error log
  cmg_csr_cfg_t                      csr_cfg;
  logic                              csr_doorbell  [ NumTiles];
  logic                              csr_err_irq;
  cmg_slice_event_t                  slice_event   [NumSlices];
  logic                              slice_init    [NumSlices];
  logic                              slice_mem_init[NumSlices];
  logic                              slice_ecc_used[NumSlices];
  logic                              err_valid     [NumSlices];
  logic                              err_ready     [NumSlices];
  cmg_err_rec_t                      err_rec       [NumSlices];
  logic             [SliceDropW-1:0] err_drop      [NumSlices];
  logic                              tile_err_valid[ NumTiles];
  logic                              tile_err_ready[ NumTiles];
  cmg_err_rec_t                      tile_err_rec  [ NumTiles];
  logic                              log_valid;
  logic                              log_pop;
  cmg_err_rec_t                      log_head;
  logic             [ LogCountW-1:0] log_count;
  logic             [ LogCountW-1:0] log_dropped;

  cmg_csr #(
      .Cfg(Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_csr (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .cfg_o(csr_cfg),
      .doorbell_o(csr_doorbell),
      .slice_event_i(slice_event),
      .init_done_i(slice_init),
      .mem_init_done_i(slice_mem_init),
      .ecc_used_i(slice_ecc_used),
      .log_valid_i(log_valid),
      .log_pop_o(log_pop),
      .log_i(log_head),
      .log_count_i(log_count),
      .log_dropped_i(log_dropped),
      .err_irq_o(csr_err_irq)
  );

  cmg_recovery_log #(
      .Cfg(Cfg)
  ) u_recovery_log (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .err_valid_i(err_valid),
      .err_ready_o(err_ready),
      .err_i(err_rec),
      .slice_drop_i(err_drop),
      .tile_err_valid_i(tile_err_valid),
      .tile_err_ready_o(tile_err_ready),
      .tile_err_i(tile_err_rec),
      .log_valid_o(log_valid),
      .log_pop_i(log_pop),
      .log_o(log_head),
      .log_count_o(log_count),
      .log_dropped_o(log_dropped)
  );

  // Configuration is registered once per mesh row before it fans out, so the
  // long wires from the register block end in a flop. Writes take effect one
  // cycle later at every node.
  cmg_csr_cfg_t row_cfg_q[MeshY];

  for (genvar y = 0; y < MeshY; y++) begin : gen_row
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        row_cfg_q[y] <= CsrCfgReset;
      end else begin
        row_cfg_q[y] <= csr_cfg;
      end
    end
  end

  logic [NumTiles-1:0] err_irq_tiles;

  // mesh links
  cmg_link_t   link_in   [NumNodes][NumPorts];
  cmg_link_t   link_out  [NumNodes][NumPorts];
  cmg_credit_t credit_in [NumNodes][NumPorts];
  cmg_credit_t credit_out[NumNodes][NumPorts];

  for (genvar n = 0; n < NumNodes; n++) begin : gen_node
    localparam int unsigned X = n % MeshX;
    localparam int unsigned Y = n / MeshX;
    localparam cmg_node_t Node = '{y: CoordW'(Y), x: CoordW'(X)};
    localparam int SliceIndex = slice_at(Node);
    localparam bit HasSlice = SliceIndex >= 0;

    // neighbour links, edges tied off
    if (Y > 0) begin : gen_north
      assign link_in[n][PortNorth]   = link_out[n-MeshX][PortSouth];
      assign credit_in[n][PortNorth] = credit_out[n-MeshX][PortSouth];
    end else begin : gen_north_edge
      assign link_in[n][PortNorth]   = '0;
      assign credit_in[n][PortNorth] = '0;
    end

    if (X < MeshX - 1) begin : gen_east
      assign link_in[n][PortEast]   = link_out[n+1][PortWest];
      assign credit_in[n][PortEast] = credit_out[n+1][PortWest];
    end else begin : gen_east_edge
      assign link_in[n][PortEast]   = '0;
      assign credit_in[n][PortEast] = '0;
    end

    if (Y < MeshY - 1) begin : gen_south
      assign link_in[n][PortSouth]   = link_out[n+MeshX][PortNorth];
      assign credit_in[n][PortSouth] = credit_out[n+MeshX][PortNorth];
    end else begin : gen_south_edge
      assign link_in[n][PortSouth]   = '0;
      assign credit_in[n][PortSouth] = '0;
    end

    if (X > 0) begin : gen_west
      assign link_in[n][PortWest]   = link_out[n-1][PortEast];
      assign credit_in[n][PortWest] = credit_out[n-1][PortEast];
    end else begin : gen_west_edge
      assign link_in[n][PortWest]   = '0;
      assign credit_in[n][PortWest] = '0;
    end

    cmg_noc_router #(
        .Cfg(Cfg)
    ) u_router (
        .clk_i(clk_i),
        .rst_ni(rst_n),
        .node_i(Node),
        .link_i(link_in[n]),
        .credit_o(credit_out[n]),
        .link_o(link_out[n]),
        .credit_i(credit_in[n])
    );

    // tile reset
    logic tile_rst_sync;
    logic tile_clear;

    // The synchronizer resets to "in tile reset", so the tile port stays closed
    // until the synchronized tile_rst_ni is known to be high. The recovery unit
    // starts no sequence for a tile reset that is active as rst_ni ends.
    cmg_sync #(
        .Stages(Cfg.reset_sync_stages),
        .ResetValue(1'b0)
    ) u_tile_rst_sync (
        .clk_i(clk_i),
        .rst_ni(rst_n),
        .d_i(tile_rst_ni[n]),
        .q_o(tile_rst_sync)
    );

    assign tile_clear = !tile_rst_sync;

    // doorbell and error interrupt
    logic doorbell_q;
    logic err_irq_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        doorbell_q <= 1'b0;
        err_irq_q  <= 1'b0;
      end else begin
        doorbell_q <= csr_doorbell[n];
        err_irq_q  <= csr_err_irq && csr_cfg.err_target == TileIdW'(n);
      end
    end

    assign err_irq_tiles[n] = err_irq_q;

    // node streams
    logic          agent_req_valid;
    logic          agent_req_ready;
    cmg_req_flit_t agent_req;
    logic          agent_rsp_out_valid;
    logic          agent_rsp_out_ready;
    cmg_rsp_flit_t agent_rsp_out;
    logic          agent_fwd_valid;
    logic          agent_fwd_ready;
    cmg_fwd_flit_t agent_fwd;
    logic          agent_rsp_in_valid;
    logic          agent_rsp_in_ready;
    cmg_rsp_flit_t agent_rsp_in;
    logic          slice_req_valid;
    logic          slice_req_ready;
    cmg_req_flit_t slice_req;
    logic          slice_fwd_valid;
    logic          slice_fwd_ready;
    cmg_fwd_flit_t slice_fwd;
    logic          slice_rsp_valid;
    logic          slice_rsp_ready;
    cmg_rsp_flit_t slice_rsp;

    cmg_tile_agent #(
        .Cfg(Cfg),
        .axi_req_t(axi_req_t),
        .axi_rsp_t(axi_rsp_t),
        .req_flit_t(cmg_req_flit_t),
        .fwd_flit_t(cmg_fwd_flit_t),
        .rsp_flit_t(cmg_rsp_flit_t)
    ) u_tile_agent (
        .clk_i(clk_i),
        .rst_ni(rst_n),
        .tile_clear_i(tile_clear),
        .tile_id_i(TileIdW'(n)),
        .csr_cfg_i(row_cfg_q[Y]),
        .doorbell_i(doorbell_q),
        .err_irq_i(err_irq_q),
        .axi_req_i(axi_req_i[n]),
        .axi_rsp_o(axi_rsp_o[n]),
        .wait_req_o(wait_req_o[n]),
        .wait_ack_i(wait_ack_i[n]),
        .wake_o(wake_o[n]),
        .irq_o(irq_o[n]),
        .req_valid_o(agent_req_valid),
        .req_ready_i(agent_req_ready),
        .req_o(agent_req),
        .rsp_out_valid_o(agent_rsp_out_valid),
        .rsp_out_ready_i(agent_rsp_out_ready),
        .rsp_out_o(agent_rsp_out),
        .fwd_valid_i(agent_fwd_valid),
        .fwd_ready_o(agent_fwd_ready),
        .fwd_i(agent_fwd),
        .rsp_in_valid_i(agent_rsp_in_valid),
        .rsp_in_ready_o(agent_rsp_in_ready),
        .rsp_in_i(agent_rsp_in),
        .err_valid_o(tile_err_valid[n]),
        .err_ready_i(tile_err_ready[n]),
        .err_o(tile_err_rec[n])
    );

    cmg_noc_ni #(
        .Cfg(Cfg),
        .HasSlice(HasSlice),
        .req_flit_t(cmg_req_flit_t),
        .fwd_flit_t(cmg_fwd_flit_t),
        .rsp_flit_t(cmg_rsp_flit_t)
    ) u_ni (
        .clk_i(clk_i),
        .rst_ni(rst_n),
        .agent_req_valid_i(agent_req_valid),
        .agent_req_ready_o(agent_req_ready),
        .agent_req_i(agent_req),
        .agent_rsp_valid_i(agent_rsp_out_valid),
        .agent_rsp_ready_o(agent_rsp_out_ready),
        .agent_rsp_i(agent_rsp_out),
        .agent_fwd_valid_o(agent_fwd_valid),
        .agent_fwd_ready_i(agent_fwd_ready),
        .agent_fwd_o(agent_fwd),
        .agent_rsp_valid_o(agent_rsp_in_valid),
        .agent_rsp_ready_i(agent_rsp_in_ready),
        .agent_rsp_o(agent_rsp_in),
        .slice_req_valid_o(slice_req_valid),
        .slice_req_ready_i(slice_req_ready),
        .slice_req_o(slice_req),
        .slice_fwd_valid_i(slice_fwd_valid),
        .slice_fwd_ready_o(slice_fwd_ready),
        .slice_fwd_i(slice_fwd),
        .slice_rsp_valid_i(slice_rsp_valid),
        .slice_rsp_ready_o(slice_rsp_ready),
        .slice_rsp_i(slice_rsp),
        .link_o(link_in[n][PortLocal]),
        .credit_i(credit_out[n][PortLocal]),
        .link_i(link_out[n][PortLocal]),
        .credit_o(credit_in[n][PortLocal])
    );

    if (HasSlice) begin : gen_slice
      logic joint_rst_n;
      logic run;
      logic chi_run;
      logic chi_rst_n;

      // Each reset is synchronized on both edges for the state on either side of the
      // CHI port's crossing, so that state changes only at clock edges when the other
      // side is reset alone. Only the joint reset clears those synchronizers at once.
      assign joint_rst_n = rst_ni || chi_rst_ni[SliceIndex];

      cmg_sync #(
          .Stages    (Cfg.reset_sync_stages),
          .ResetValue(1'b0)
      ) u_run_sync (
          .clk_i (clk_i),
          .rst_ni(joint_rst_n),
          .d_i   (rst_ni),
          .q_o   (run)
      );

      cmg_sync #(
          .Stages    (Cfg.reset_sync_stages),
          .ResetValue(1'b0)
      ) u_chi_run_sync (
          .clk_i (clk_i),
          .rst_ni(joint_rst_n),
          .d_i   (chi_rst_ni[SliceIndex]),
          .q_o   (chi_run)
      );

      // the port's control outputs drop with the pin and rise with chi_run
      assign chi_rst_n = chi_run && chi_rst_ni[SliceIndex];

      cmg_slice #(
          .Cfg(Cfg),
          .req_flit_t(cmg_req_flit_t),
          .fwd_flit_t(cmg_fwd_flit_t),
          .rsp_flit_t(cmg_rsp_flit_t),
          .chi_req_flit_t(chi_req_flit_t),
          .chi_rsp_flit_t(chi_rsp_flit_t),
          .chi_dat_flit_t(chi_dat_flit_t)
      ) u_slice (
          .clk_i(clk_i),
          .rst_ni(rst_n),
          .run_i(run),
          .slice_id_i(SliceIdW'(SliceIndex)),
          .node_i(Node),
          .csr_cfg_i(row_cfg_q[Y]),
          .req_valid_i(slice_req_valid),
          .req_ready_o(slice_req_ready),
          .req_i(slice_req),
          .fwd_valid_o(slice_fwd_valid),
          .fwd_ready_i(slice_fwd_ready),
          .fwd_o(slice_fwd),
          .rsp_valid_o(slice_rsp_valid),
          .rsp_ready_i(slice_rsp_ready),
          .rsp_o(slice_rsp),
          .event_o(slice_event[SliceIndex]),
          .init_done_o(slice_init[SliceIndex]),
          .mem_init_done_o(slice_mem_init[SliceIndex]),
          .ecc_used_o(slice_ecc_used[SliceIndex]),
          .err_valid_o(err_valid[SliceIndex]),
          .err_ready_i(err_ready[SliceIndex]),
          .err_o(err_rec[SliceIndex]),
          .err_drop_o(err_drop[SliceIndex]),
          .chi_rst_ni(chi_rst_n),
          .chi_run_i(chi_run),
          .chi_node_id_i(chi_node_id_i[SliceIndex]),
          .chi_rxreq_flitpend_i(chi_rxreq_flitpend_i[SliceIndex]),
          .chi_rxreq_flitv_i(chi_rxreq_flitv_i[SliceIndex]),
          .chi_rxreq_flit_i(chi_rxreq_flit_i[SliceIndex]),
          .chi_rxreq_lcrdv_o(chi_rxreq_lcrdv_o[SliceIndex]),
          .chi_rxdat_flitpend_i(chi_rxdat_flitpend_i[SliceIndex]),
          .chi_rxdat_flitv_i(chi_rxdat_flitv_i[SliceIndex]),
          .chi_rxdat_flit_i(chi_rxdat_flit_i[SliceIndex]),
          .chi_rxdat_lcrdv_o(chi_rxdat_lcrdv_o[SliceIndex]),
          .chi_txrsp_flitpend_o(chi_txrsp_flitpend_o[SliceIndex]),
          .chi_txrsp_flitv_o(chi_txrsp_flitv_o[SliceIndex]),
          .chi_txrsp_flit_o(chi_txrsp_flit_o[SliceIndex]),
          .chi_txrsp_lcrdv_i(chi_txrsp_lcrdv_i[SliceIndex]),
          .chi_txdat_flitpend_o(chi_txdat_flitpend_o[SliceIndex]),
          .chi_txdat_flitv_o(chi_txdat_flitv_o[SliceIndex]),
          .chi_txdat_flit_o(chi_txdat_flit_o[SliceIndex]),
          .chi_txdat_lcrdv_i(chi_txdat_lcrdv_i[SliceIndex]),
          .chi_rxlinkactivereq_i(chi_rxlinkactivereq_i[SliceIndex]),
          .chi_rxlinkactiveack_o(chi_rxlinkactiveack_o[SliceIndex]),
          .chi_txlinkactivereq_o(chi_txlinkactivereq_o[SliceIndex]),
          .chi_txlinkactiveack_i(chi_txlinkactiveack_i[SliceIndex]),
          .chi_rxsactive_i(chi_rxsactive_i[SliceIndex]),
          .chi_txsactive_o(chi_txsactive_o[SliceIndex])
      );
    end else begin : gen_no_slice
      assign slice_req_ready = 1'b0;
      assign slice_fwd_valid = 1'b0;
      assign slice_fwd = '0;
      assign slice_rsp_valid = 1'b0;
      assign slice_rsp = '0;
    end
  end

  // assertions
`ifndef SYNTHESIS
  initial begin
    assert (NumNodes == NumTiles && NumTiles <= MaxTiles && NumSlices <= MaxSlices)
    else $fatal(1, "build needs one tile per mesh node");
  end

  for (genvar s = 0; s < NumSlices; s++) begin : gen_slice_checks
    initial begin
      assert (32'(Cfg.slice_node[s].x) < MeshX && 32'(Cfg.slice_node[s].y) < MeshY)
      else $fatal(1, "slice %0d placed outside the mesh", s);
      for (int unsigned other = s + 1; other < NumSlices; other++) begin
        assert (Cfg.slice_node[other] != Cfg.slice_node[s])
        else $fatal(1, "slices %0d and %0d share a node", other, s);
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0(err_irq_tiles))
  else $error("error interrupt raised at more than one tile");
`endif

endmodule

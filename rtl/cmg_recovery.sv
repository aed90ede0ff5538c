module cmg_recovery
  import cmg_pkg::*;
#(
    parameter cmg_cfg_t Cfg = CmgCfgSmall,
    parameter type req_flit_t = cmg_req_flit_t
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    input  logic [TileIdW-1:0] tile_id_i,
    output logic               enable_o,

    // NEXT registers
    output logic release_all_o,
    input  logic next_busy_i,

    // PURGE to every slice
    output logic      purge_valid_o,
    output req_flit_t purge_o,
    input  logic      purge_taken_i,
    input  logic      purge_done_i
);

  localparam int unsigned OutstandingW = SliceIdW + 2;

  typedef enum logic [2:0] {
    RecIdle,
    RecRelease,
    RecDrain,
    RecPurge,
    RecCollect
  } rec_state_e;

  rec_state_e                    state_q;
  rec_state_e                    state_d;
  logic                          clear_q;
  logic       [    SliceIdW-1:0] slice_q;
  logic       [OutstandingW-1:0] outstanding_q;

  assign release_all_o = state_q == RecRelease;
  assign purge_valid_o = state_q == RecPurge;

  always_comb begin
    purge_o = '0;
    purge_o.hdr.mtype = MsgPurge;
    purge_o.hdr.dst = Cfg.slice_node[slice_q];
    purge_o.hdr.src = tile_id_i;
  end

  // sequence: release and abandon, drain the releases, purge, collect PURGE_DONE
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      RecRelease: state_d = RecDrain;
      RecDrain: begin
        if (!next_busy_i) begin
          state_d = RecPurge;
        end
      end
      RecPurge: begin
        if (purge_taken_i && 32'(slice_q) == Cfg.num_slices - 1) begin
          state_d = RecCollect;
        end
      end
      RecCollect: begin
        if (outstanding_q == '0 && !clear_i) begin
          state_d = RecIdle;
        end
      end
      default: ;
    endcase
    if (clear_i && !clear_q) begin
      state_d = RecRelease;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RecIdle;
      clear_q <= 1'b0;
      slice_q <= '0;
      outstanding_q <= '0;
      enable_o <= 1'b0;
    end else begin
      state_q  <= state_d;
      clear_q  <= clear_i;
      enable_o <= state_d == RecIdle && !clear_i;
      if (state_d == RecRelease) begin
        slice_q <= '0;
      end else if (purge_taken_i) begin
        slice_q <= slice_q + 1'b1;
      end
      if (purge_taken_i && !purge_done_i) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (purge_done_i && !purge_taken_i) begin
        outstanding_q <= outstanding_q - 1'b1;
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) purge_done_i |-> outstanding_q != '0)
  else $error("PURGE_DONE without an outstanding PURGE");

  assert property (@(posedge clk_i) disable iff (!rst_ni) purge_taken_i |-> purge_valid_o)
  else $error("PURGE taken while none is offered");

  assert property (@(posedge clk_i) disable iff (!rst_ni) enable_o |-> state_q == RecIdle)
  else $error("port enabled during the recovery sequence");
`endif

endmodule

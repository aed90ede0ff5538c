module cmg_recovery
  import cmg_pkg::*;
#(
    parameter cmg_cfg_t Cfg = CmgCfgSmall,
    parameter type req_flit_t = cmg_req_flit_t
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   clear_i,
    input  logic [    TileIdW-1:0] tile_id_i,
    input  logic [LeaseLimitW-1:0] lease_limit_i,
    output logic                   enable_o,

    // NEXT registers
    output logic release_all_o,
    input  logic next_busy_i,

    // wake-one returns still queued
    input logic wake_busy_i,

    // PURGE to every slice
    output logic      purge_valid_o,
    output req_flit_t purge_o,
    input  logic      purge_taken_i,
    input  logic      purge_done_i,

    // holds under lease
    input  logic         [   NumNext-1:0]                lock_held_i,
    input  logic         [   NumNext-1:0][LockAddrW-4:0] lock_word_i,
    input  logic         [NumWindows-1:0]                range_held_i,
    input  logic         [NumWindows-1:0][  DomainW-1:0] range_domain_i,
    output logic         [   NumNext-1:0]                lock_report_o,
    output logic                                         lease_irq_o,
    output logic                                         err_valid_o,
    input  logic                                         err_ready_i,
    output cmg_err_rec_t                                 err_o
);

  localparam int unsigned OutstandingW = SliceIdW + 2;
  localparam int unsigned NumHolds = NumNext + NumWindows;
  localparam int unsigned HoldW = $clog2(NumHolds);
  localparam int unsigned LimitW = $bits(lease_limit_i);
  localparam int unsigned TickShift = 4;
  localparam int unsigned PrescaleW = LimitW - TickShift;
  localparam int unsigned LeaseTicks = 17;
  localparam int unsigned TickCountW = $clog2(LeaseTicks + 1);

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
        if (outstanding_q == '0 && !clear_i && !wake_busy_i) begin
          state_d = RecIdle;
        end
      end
      default: ;
    endcase
    // A reset during the sequence only extends it, because the closed port has
    // let in nothing that needs releasing or purging since it began.
    if (clear_i && !clear_q && state_q == RecIdle) begin
      state_d = RecRelease;
    end
  end

  // A tile reset that is already active when rst_ni ends starts no sequence,
  // because rst_ni has left nothing to release or purge, but it keeps the port
  // closed until it ends.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RecIdle;
      clear_q <= 1'b1;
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

  // A tick comes every (LEASE_LIMIT >> 4) + 1 cycles. A new limit restarts the
  // prescaler and every running lease.
  logic [   LimitW-1:0] limit_q;
  logic [PrescaleW-1:0] prescale_q;
  logic                 restart;
  logic                 lease_on;
  logic                 tick;

  assign restart  = lease_limit_i != limit_q;
  assign lease_on = limit_q != '0;
  assign tick     = lease_on && !restart && prescale_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
      prescale_q <= '0;
    end else begin
      limit_q <= lease_limit_i;
      if (restart || prescale_q == '0) begin
        prescale_q <= lease_limit_i[LimitW-1:TickShift];
      end else begin
        prescale_q <= prescale_q - 1'b1;
      end
    end
  end

  // One tick counter per hold, and the 17th tick expires the lease once. A
  // counter waits at 16 while an earlier record of its hold is still queued, so
  // that every expiry gets its own record.
  logic [NumHolds-1:0]                 held;
  logic [NumHolds-1:0][TickCountW-1:0] ticks_q;
  logic [NumHolds-1:0]                 expire;
  logic [NumHolds-1:0]                 report_q;

  assign held = {range_held_i, lock_held_i};

  for (genvar h = 0; h < NumHolds; h++) begin : gen_hold
    assign expire[h] = held[h] && tick && !report_q[h] && ticks_q[h] == TickCountW'(LeaseTicks - 1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ticks_q[h] <= '0;
      end else if (!held[h] || restart || !lease_on) begin
        ticks_q[h] <= '0;
      end else if (tick && ticks_q[h] != TickCountW'(LeaseTicks) &&
                   !(report_q[h] && ticks_q[h] == TickCountW'(LeaseTicks - 1))) begin
        ticks_q[h] <= ticks_q[h] + 1'b1;
      end
    end
  end

  // error records, lowest hold first, one in flight
  logic         [   HoldW-1:0] pick;
  logic                        take;
  cmg_err_rec_t                record;
  logic         [NumHolds-1:0] taken;

  always_comb begin
    pick = '0;
    for (int h = NumHolds - 1; h >= 0; h--) begin
      if (report_q[h]) begin
        pick = HoldW'(h);
      end
    end
  end

  assign take = report_q != '0 && (!err_valid_o || err_ready_i);

  always_comb begin
    logic [LockAddrW-1:0] lock_addr;
    logic [  DomainW-1:0] domain;
    logic [  WindowW-1:0] window;
    lock_addr = {lock_word_i[NextW'(pick)], 3'b000};
    window = WindowW'(pick - HoldW'(NumNext));
    domain = range_domain_i[window];
    record = '0;
    record.code = ErrLeaseExpired;
    record.tile = tile_id_i;
    if (32'(pick) < NumNext) begin
      record.slice = cmg_lock_slice(Cfg, lock_addr);
      record.addr  = lock_addr;
    end else begin
      record.slice = cmg_domain_slice(domain);
      record.addr  = LockAddrW'({window, 3'b000, domain});
    end
    taken = '0;
    taken[pick] = take;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= '0;
      err_valid_o <= 1'b0;
      lease_irq_o <= 1'b0;
    end else begin
      report_q <= (report_q & ~taken) | expire;
      lease_irq_o <= expire != '0;
      if (take) begin
        err_valid_o <= 1'b1;
      end else if (err_ready_i) begin
        err_valid_o <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      err_o <= record;
    end
  end

  // a NEXT register keeps its lock word until its record has left
  assign lock_report_o = report_q[NumNext-1:0];

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) purge_done_i |-> outstanding_q != '0)
  else $error("PURGE_DONE without an outstanding PURGE");

  assert property (@(posedge clk_i) disable iff (!rst_ni) purge_taken_i |-> purge_valid_o)
  else $error("PURGE taken while none is offered");

  assert property (@(posedge clk_i) disable iff (!rst_ni) enable_o |-> state_q == RecIdle)
  else $error("port enabled during the recovery sequence");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid_o && !err_ready_i |=> err_valid_o && $stable(
      err_o
  ))
  else $error("lease record changed or withdrawn while waiting");
`endif

endmodule

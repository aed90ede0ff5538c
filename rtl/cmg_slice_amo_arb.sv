module cmg_slice_amo_arb (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     run_i,
    input  logic                     mesh_valid_i,
    output logic                     mesh_ready_o,
    input  cmg_amo_pkg::cmg_amo_in_t mesh_i,
    input  logic                     chi_valid_i,
    output logic                     chi_ready_o,
    input  cmg_chi_pkg::cmg_amo_in_t chi_i,
    output logic                     unit_valid_o,
    input  logic                     unit_ready_i,
    output cmg_amo_pkg::cmg_amo_in_t unit_o,
    input  logic                     chi_ans_valid_i,
    output logic                     chi_idle_o
);

  localparam int unsigned CountW = cmg_chi_pkg::ChiEntryCountW;

  logic                                  skid_valid_q;
  cmg_chi_pkg::cmg_amo_in_t              skid_q;
  logic                                  chi_pending;
  cmg_chi_pkg::cmg_amo_in_t              chi_head;
  logic                                  pick_chi;
  logic                                  prefer_chi_q;
  logic                                  chi_taken;
  logic                                  chi_sent;
  logic                     [CountW-1:0] chi_count_q;

  // A request that the unit does not take waits in the skid register, so
  // chi_ready_o is a flop and no mesh or unit ready reaches the port. The port
  // waits while the register is full, which keeps CHI operations in order.
  assign chi_ready_o = !skid_valid_q;
  assign chi_pending = skid_valid_q || chi_valid_i;
  assign chi_head = skid_valid_q ? skid_q : chi_i;

  // round robin between the mesh and the CHI port, the loser first next time
  assign pick_chi = chi_pending && (!mesh_valid_i || prefer_chi_q);
  assign unit_valid_o = mesh_valid_i || chi_pending;
  assign unit_o = pick_chi ? cmg_amo_pkg::cmg_amo_in_t'(chi_head) : mesh_i;
  assign mesh_ready_o = unit_ready_i && !pick_chi;
  assign chi_taken = chi_valid_i && chi_ready_o;
  assign chi_sent = pick_chi && unit_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_chi_q <= 1'b0;
    end else if (!run_i) begin
      prefer_chi_q <= 1'b0;
    end else if (mesh_valid_i && chi_pending && unit_ready_i) begin
      prefer_chi_q <= !pick_chi;
    end
  end

  // skid register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
    end else if (!run_i) begin
      skid_valid_q <= 1'b0;
    end else if (skid_valid_q) begin
      skid_valid_q <= !chi_sent;
    end else begin
      skid_valid_q <= chi_valid_i && !chi_sent;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chi_taken) begin
      skid_q <= chi_i;
    end
  end

  // CHI operations inside the AMO unit, so the port knows when none from before chi_rst_ni is left
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chi_count_q <= '0;
    end else if (!run_i) begin
      chi_count_q <= '0;
    end else begin
      chi_count_q <= chi_count_q + CountW'(chi_taken) - CountW'(chi_ans_valid_i);
    end
  end

  assign chi_idle_o = chi_count_q == '0;

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i)
                   chi_ans_valid_i |-> chi_count_q != '0 || chi_taken)
  else $error("CHI answer with no CHI operation in the AMO unit");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) chi_count_q != '1)
  else $error("CHI operation count overflowed");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i)
                   mesh_valid_i && chi_pending && unit_ready_i |=>
                   !(mesh_valid_i && chi_pending && $past(
      pick_chi
  ) == pick_chi))
  else $error("AMO input granted the same source twice while both waited");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i) skid_valid_q |-> !chi_taken)
  else $error("CHI request taken while the skid register was full");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i)
                   skid_valid_q && !chi_sent |=> skid_valid_q && $stable(
      skid_q
  ))
  else $error("skid register overwritten or dropped while full");

  // CHI operations reach the unit in the order the port sent them
  cmg_chi_pkg::cmg_amo_in_t port_order[$];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni || !run_i) begin
      port_order.delete();
    end else begin
      if (chi_taken) begin
        port_order.push_back(chi_i);
      end
      if (chi_sent) begin
        if (port_order.size() == 0 || unit_o != cmg_amo_pkg::cmg_amo_in_t'(port_order[0])) begin
          $error("CHI operation sent out of order");
        end
        if (port_order.size() != 0) begin
          void'(port_order.pop_front());
        end
      end
      if (port_order.size() > 1) begin
        $error("more than one CHI operation held");
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_i)
                   chi_taken && !chi_sent |=> skid_valid_q && skid_q == $past(
      chi_i
  ))
  else $error("CHI request neither sent nor held");

  // inputs from the CHI port's reset domain
  realtime edge_time;

  // A blocking write in a process of its own records the edge before any flop of that edge
  // updates, so every change made by the edge matches it.
  initial begin
    forever begin
      @(posedge clk_i);
      edge_time = $realtime;
    end
  end

  always @(chi_valid_i or chi_i) begin
    if (rst_ni && $realtime != edge_time) begin
      $error("CHI request changed between clock edges");
    end
  end
`endif

endmodule

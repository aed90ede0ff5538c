module cmg_clk_ctrl #(
    parameter type axi_req_t = cmg_pkg::cmg_axi_req_t,
    parameter type axi_rsp_t = cmg_pkg::cmg_axi_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     tile_rst_ni,
    input  logic     wait_req_i,
    input  logic     wake_i,
    output logic     wait_ack_o,
    output logic     frozen_o,
    input  axi_req_t axi_req_i,
    input  axi_rsp_t axi_rsp_i,
    input  int unsigned reads_open_i,
    input  int unsigned reads_done_i
);

  typedef enum logic [1:0] {
    Running,
    Acked,
    Stopped,
    Restarted
  } ctrl_state_e;

  // knobs, latencies in cycles
  bit enable = 1'b1;
  int unsigned ack_latency_min = 0;
  int unsigned ack_latency_max = 3;
  int unsigned stop_latency_min = 1;
  int unsigned stop_latency_max = 3;
  int unsigned restart_latency_max = 2;
  int unsigned drop_latency_max = 2;

  // statistics
  longint unsigned gated_cycles = 0;
  int unsigned entries = 0;
  int unsigned stops = 0;
  int unsigned restarts = 0;
  int unsigned violations = 0;

  ctrl_state_e state;

  // checks start with the first reset, before which the design holds its power-up state
  bit armed = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) armed <= 1'b1;
  end

  int unsigned count;
  int unsigned latency;
  logic tile_reset_seen;

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return high > low ? $urandom_range(high, low) : low;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state <= Running;
      wait_ack_o <= 1'b0;
      frozen_o <= 1'b0;
      count = 0;
      latency = pick(ack_latency_min, ack_latency_max);
    end else begin
      case (state)
        Running: begin
          if (wait_req_i && enable) begin
            if (count >= latency) begin
              wait_ack_o <= 1'b1;
              state <= Acked;
              entries++;
              count = 0;
              latency = pick(stop_latency_min < 1 ? 1 : stop_latency_min, stop_latency_max);
            end else begin
              count++;
            end
          end else begin
            count = 0;
          end
        end
        Acked: begin
          if (wake_i || !wait_req_i) begin
            state <= Restarted;
            count = 0;
            latency = pick(0, drop_latency_max);
          end else begin
            count++;
            if (count >= latency) begin
              frozen_o <= 1'b1;
              state <= Stopped;
              stops++;
              count = 0;
              latency = pick(0, restart_latency_max);
            end
          end
        end
        Stopped: begin
          if (wake_i || !wait_req_i) begin
            if (count >= latency) begin
              frozen_o <= 1'b0;
              state <= Restarted;
              restarts++;
              count = 0;
              latency = pick(0, drop_latency_max);
            end else begin
              count++;
            end
          end
        end
        default: begin
          if (count >= latency) begin
            wait_ack_o <= 1'b0;
            state <= Running;
            count = 0;
            latency = pick(ack_latency_min, ack_latency_max);
          end else begin
            count++;
          end
        end
      endcase
      if (frozen_o) begin
        gated_cycles++;
      end
    end
  end

  // A wake seen with wait_ack high must last until the read that was oldest then has its R
  // handshake (reads complete in order), unless a tile reset dropped it. A wake raised by the
  // core's own AXI traffic may fall while that read is still held unanswered, so the check
  // applies once the port has offered the beat (RVALID seen while the core runs).
  logic wake_seen;
  logic episode;
  logic offered;
  int unsigned target_done;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_seen = 1'b0;
      episode = 1'b0;
      offered = 1'b0;
      target_done = 0;
      tile_reset_seen = 1'b0;
    end else begin
      if (wake_i && wait_ack_o && !episode) begin
        episode = 1'b1;
        offered = 1'b0;
        target_done = reads_open_i != 0 ? reads_done_i + 1 : 0;
      end
      if (episode && axi_rsp_i.r_valid && !frozen_o) offered = 1'b1;
      if (wake_seen && !wake_i) begin
        if (armed && episode && offered && reads_done_i < target_done && !tile_reset_seen) begin
          violations++;
          $display("ERROR %m at %0t: wake fell before the held read's R handshake", $time);
        end
        episode = 1'b0;
      end
      if (!tile_rst_ni) begin
        tile_reset_seen = 1'b1;
      end else if (!wake_i) begin
        tile_reset_seen = 1'b0;
      end
      wake_seen = wake_i;
    end
  end

  // assertions
  `ifndef SYNTHESIS
  logic any_handshake;
  assign any_handshake = axi_req_i.aw_valid && axi_rsp_i.aw_ready ||
      axi_req_i.w_valid && axi_rsp_i.w_ready || axi_req_i.ar_valid && axi_rsp_i.ar_ready ||
      axi_rsp_i.b_valid && axi_req_i.b_ready || axi_rsp_i.r_valid && axi_req_i.r_ready;

  no_transfer_while_stopped :
  assert property (@(posedge clk_i) disable iff (!armed || !rst_ni) frozen_o |-> !any_handshake)
  else begin
    violations++;
    $display("ERROR %m at %0t: AXI handshake while the core clock is stopped", $time);
  end

  // a registered port reacts to the wait_ack it sampled, a combinational one to the current
  // level, so only a rise with wait_ack high in both cycles is a violation
  no_rise_while_acked :
  assert property (@(posedge clk_i) disable iff (!armed || !rst_ni)
      $past(wait_ack_o) && wait_ack_o |-> !($rose(axi_rsp_i.aw_ready) || $rose(axi_rsp_i.w_ready) ||
      $rose(axi_rsp_i.ar_ready) || $rose(axi_rsp_i.b_valid) || $rose(axi_rsp_i.r_valid)))
  else begin
    violations++;
    $display("ERROR %m at %0t: READY or VALID raised while wait_ack is high", $time);
  end

  wait_req_rise :
  assert property (@(posedge clk_i) disable iff (!armed || !rst_ni)
      $rose(wait_req_i) |-> !$past(wait_ack_o) && !$past(wake_i))
  else begin
    violations++;
    $display("ERROR %m at %0t: wait_req rose with wait_ack or wake high", $time);
  end

  wait_req_with_wake :
  assert property (@(posedge clk_i) disable iff (!armed || !rst_ni) !(wait_req_i && wake_i))
  else begin
    violations++;
    $display("ERROR %m at %0t: wait_req and wake both high", $time);
  end

  entry_cancel :
  assert property (@(posedge clk_i) disable iff (!armed || !rst_ni || !tile_rst_ni)
      wait_req_i && !wait_ack_o &&
      (axi_req_i.aw_valid || axi_req_i.w_valid || axi_req_i.ar_valid) |=> !wait_req_i)
  else begin
    violations++;
    $display("ERROR %m at %0t: wait_req stayed high after a VALID appeared", $time);
  end

  wake_holds_while_acked :
  assert property (@(posedge clk_i) disable iff (!armed || !rst_ni) $fell(wake_i) |-> !$past(wait_ack_o))
  else begin
    violations++;
    $display("ERROR %m at %0t: wake fell while wait_ack was high", $time);
  end

  valid_while_acked_wakes :
  assert property (@(posedge clk_i) disable iff (!armed || !rst_ni || !tile_rst_ni)
      wait_ack_o && (axi_req_i.aw_valid || axi_req_i.w_valid || axi_req_i.ar_valid) |=> ##[0:1] wake_i)
  else begin
    violations++;
    $display("ERROR %m at %0t: VALID seen while wait_ack high did not raise wake", $time);
  end

  restart_bound :
  assert property (@(posedge clk_i) disable iff (!armed || !rst_ni)
      frozen_o && (wake_i || !wait_req_i) |-> ##[0:8] !frozen_o)
  else begin
    violations++;
    $display("ERROR %m at %0t: clock not restarted after wake", $time);
  end
  `endif

endmodule

module front_clock_model (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        wait_req_i,
    input  logic        wake_i,
    input  int unsigned ack_latency_i,
    input  int unsigned stop_latency_i,
    input  int unsigned restart_latency_i,
    input  int unsigned drop_latency_i,
    output logic        wait_ack_o,
    output logic        core_run_o,
    output int unsigned stop_count_o
);

  typedef enum logic [2:0] {
    Idle,
    AckWait,
    Acked,
    Stopped,
    RestartWait,
    DropWait
  } state_e;

  state_e      state_q;
  int unsigned count_q;

  // core_run_o low means the clock edge at the end of the cycle does not reach the core.
  // The ack is raised after the latency even if wait_req has fallen meanwhile.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= Idle;
      count_q      <= 0;
      wait_ack_o   <= 1'b0;
      core_run_o   <= 1'b1;
      stop_count_o <= 0;
    end else begin
      unique case (state_q)
        Idle: begin
          if (wait_req_i) begin
            if (ack_latency_i == 0) begin
              wait_ack_o <= 1'b1;
              count_q    <= 0;
              state_q    <= Acked;
            end else begin
              count_q <= ack_latency_i;
              state_q <= AckWait;
            end
          end
        end

        AckWait: begin
          if (count_q == 1) begin
            wait_ack_o <= 1'b1;
            count_q    <= 0;
            state_q    <= Acked;
          end else begin
            count_q <= count_q - 1;
          end
        end

        Acked: begin
          if (wake_i || !wait_req_i) begin
            if (drop_latency_i == 0) begin
              wait_ack_o <= 1'b0;
              state_q    <= Idle;
            end else begin
              count_q <= drop_latency_i;
              state_q <= DropWait;
            end
          end else if (count_q >= stop_latency_i) begin
            core_run_o   <= 1'b0;
            stop_count_o <= stop_count_o + 1;
            state_q      <= Stopped;
          end else begin
            count_q <= count_q + 1;
          end
        end

        Stopped: begin
          if (wake_i || !wait_req_i) begin
            if (restart_latency_i == 0) begin
              core_run_o <= 1'b1;
              if (drop_latency_i == 0) begin
                wait_ack_o <= 1'b0;
                state_q    <= Idle;
              end else begin
                count_q <= drop_latency_i;
                state_q <= DropWait;
              end
            end else begin
              count_q <= restart_latency_i;
              state_q <= RestartWait;
            end
          end
        end

        RestartWait: begin
          if (count_q == 1) begin
            core_run_o <= 1'b1;
            if (drop_latency_i == 0) begin
              wait_ack_o <= 1'b0;
              state_q    <= Idle;
            end else begin
              count_q <= drop_latency_i;
              state_q <= DropWait;
            end
          end else begin
            count_q <= count_q - 1;
          end
        end

        default: begin
          if (count_q == 1) begin
            wait_ack_o <= 1'b0;
            state_q    <= Idle;
          end else begin
            count_q <= count_q - 1;
          end
        end
      endcase
    end
  end

  // assertions
  a_stop_under_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !core_run_o |-> wait_ack_o);

  a_stop_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_run_o ##1 !core_run_o |-> $past(
      wait_ack_o && wait_req_i && !wake_i
  ));

endmodule

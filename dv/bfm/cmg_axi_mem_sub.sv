module cmg_axi_mem_sub #(
    parameter type axi_req_t = cmg_pkg::cmg_axi_req_t,
    parameter type axi_rsp_t = cmg_pkg::cmg_axi_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     freeze_i,
    input  axi_req_t axi_req_i,
    output axi_rsp_t axi_rsp_o
);
  import cmg_pkg::*;

  int unsigned ready_percent = 60;
  int unsigned valid_percent = 60;

  logic [7:0] memory[logic [AxiAddrW-1:0]];
  cmg_axi_ax_t aw_pending[$];
  cmg_axi_ax_t ar_pending[$];
  cmg_axi_b_t b_pending[$];
  cmg_axi_r_t r_pending[$];
  int unsigned w_beat;
  int unsigned errors = 0;

  axi_rsp_t rsp;

  int unsigned aw_count;
  logic b_done;
  logic r_done;

  // a frozen master takes nothing, so no handshake may count while it is frozen
  always_comb begin
    axi_rsp_o = rsp;
    if (freeze_i) begin
      axi_rsp_o.aw_ready = 1'b0;
      axi_rsp_o.w_ready = 1'b0;
      axi_rsp_o.ar_ready = 1'b0;
    end
    if (aw_count == 0) begin
      axi_rsp_o.w_ready = 1'b0;
    end
  end
  assign b_done = rsp.b_valid && axi_req_i.b_ready && !freeze_i;
  assign r_done = rsp.r_valid && axi_req_i.r_ready && !freeze_i;

  function automatic logic [AxiAddrW-1:0] beat_addr(cmg_axi_ax_t ax, int unsigned beat);
    logic [AxiAddrW-1:0] bytes;
    logic [AxiAddrW-1:0] aligned;
    logic [AxiAddrW-1:0] span;
    bytes = 1 << ax.size;
    aligned = ax.addr & ~(bytes - 1);
    case (ax.burst)
      AxiBurstFixed: return ax.addr;
      AxiBurstWrap: begin
        span = bytes * (ax.len + 1);
        return (ax.addr & ~(span - 1)) | ((aligned + beat * bytes) & (span - 1));
      end
      default: return beat == 0 ? ax.addr : aligned + beat * bytes;
    endcase
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp <= '0;
      aw_pending.delete();
      ar_pending.delete();
      b_pending.delete();
      r_pending.delete();
      w_beat = 0;
      aw_count <= 0;
    end else begin
      if (axi_req_i.aw_valid && axi_rsp_o.aw_ready) begin
        aw_pending.push_back(axi_req_i.aw);
      end
      if (axi_req_i.w_valid && axi_rsp_o.w_ready) begin
        if (aw_pending.size() == 0) begin
          errors++;
          $error("%m: W beat ahead of its address");
        end else begin
          logic [AxiAddrW-1:0] addr;
          addr = beat_addr(aw_pending[0], w_beat);
          for (int unsigned lane = 0; lane < AxiStrbW; lane++) begin
            if (axi_req_i.w.strb[lane]) begin
              memory[(addr & ~AxiAddrW'(7)) + lane] = axi_req_i.w.data[8*lane+:8];
            end
          end
          if (axi_req_i.w.last != (w_beat == aw_pending[0].len)) begin
            errors++;
            $error("%m: WLAST wrong on beat %0d", w_beat);
          end
          if (axi_req_i.w.last) begin
            b_pending.push_back('{id: aw_pending[0].id, resp: AxiRespOkay});
            void'(aw_pending.pop_front());
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end
      if (axi_req_i.ar_valid && axi_rsp_o.ar_ready) begin
        for (int unsigned beat = 0; beat <= axi_req_i.ar.len; beat++) begin
          cmg_axi_r_t r;
          logic [AxiAddrW-1:0] addr;
          addr = beat_addr(axi_req_i.ar, beat) & ~AxiAddrW'(7);
          r.id = axi_req_i.ar.id;
          r.resp = AxiRespOkay;
          r.last = beat == axi_req_i.ar.len;
          for (int unsigned lane = 0; lane < AxiStrbW; lane++) begin
            r.data[8*lane+:8] = memory.exists(addr + lane) ? memory[addr+lane] : 8'h00;
          end
          r_pending.push_back(r);
        end
      end

      if (b_done) begin
        rsp.b_valid <= 1'b0;
      end
      if ((!rsp.b_valid || b_done) && b_pending.size() != 0) begin
        if ($urandom_range(99, 0) < valid_percent) begin
          rsp.b <= b_pending.pop_front();
          rsp.b_valid <= 1'b1;
        end
      end
      if (r_done) begin
        rsp.r_valid <= 1'b0;
      end
      if ((!rsp.r_valid || r_done) && r_pending.size() != 0) begin
        if ($urandom_range(99, 0) < valid_percent) begin
          rsp.r <= r_pending.pop_front();
          rsp.r_valid <= 1'b1;
        end
      end

      aw_count <= aw_pending.size();
      rsp.aw_ready <= $urandom_range(99, 0) < ready_percent;
      rsp.w_ready <= $urandom_range(99, 0) < ready_percent;
      rsp.ar_ready <= $urandom_range(99, 0) < ready_percent;
    end
  end

  // assertions
  `ifndef SYNTHESIS
  aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.aw_valid && !axi_rsp_o.aw_ready |=> axi_req_i.aw_valid && $stable(axi_req_i.aw));
  w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.w_valid && !axi_rsp_o.w_ready |=> axi_req_i.w_valid && $stable(axi_req_i.w));
  ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.ar_valid && !axi_rsp_o.ar_ready |=> axi_req_i.ar_valid && $stable(axi_req_i.ar));
  `endif

endmodule

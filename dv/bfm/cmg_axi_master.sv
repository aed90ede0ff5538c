module cmg_axi_master #(
    parameter type axi_req_t = cmg_pkg::cmg_axi_req_t,
    parameter type axi_rsp_t = cmg_pkg::cmg_axi_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     frozen_i,
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,
    output int unsigned reads_open_o,
    output int unsigned reads_done_o
);
  import cmg_pkg::*;

  typedef struct {
    int unsigned ticket;
    cmg_axi_ax_t ax;
  } addr_item_t;

  typedef struct {
    int unsigned ticket;
    cmg_axi_w_t  w;
  } data_item_t;

  typedef struct {
    int unsigned       ticket;
    logic [AxiIdW-1:0] id;
    int unsigned       beats;
  } pending_t;

  // knobs, set by the test between transfers
  int unsigned aw_delay_max = 0;
  int unsigned w_delay_max = 0;
  int unsigned ar_delay_max = 0;
  int unsigned b_stall_percent = 0;
  int unsigned r_stall_percent = 0;
  bit b_ready_hold_low = 0;
  bit r_ready_hold_high = 0;

  longint unsigned cycle = 0;

  // checks start with the first reset, before which the design holds its power-up state
  bit armed = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) armed <= 1'b1;
  end

  int unsigned next_ticket = 1;
  int unsigned protocol_errors = 0;

  // request queues
  addr_item_t aw_queue[$];
  data_item_t w_queue[$];
  addr_item_t ar_queue[$];
  pending_t write_open[$];
  pending_t read_open[$];

  // results and timestamps per ticket
  bit done[int unsigned];
  bit aborted[int unsigned];
  logic [1:0] resp[int unsigned];
  logic [AxiDataW-1:0] rdata[int unsigned][$];
  logic [1:0] rresp[int unsigned][$];
  bit presented[int unsigned];
  longint unsigned addr_cycle[int unsigned];
  longint unsigned w_first_cycle[int unsigned];
  longint unsigned w_last_cycle[int unsigned];
  longint unsigned r_first_valid_cycle[int unsigned];
  longint unsigned done_cycle[int unsigned];

  // channel registers
  cmg_axi_ax_t aw_reg;
  logic aw_valid_reg;
  cmg_axi_w_t w_reg;
  logic w_valid_reg;
  int unsigned w_ticket_reg;
  cmg_axi_ax_t ar_reg;
  logic ar_valid_reg;
  logic b_ready_reg;
  logic r_ready_reg;
  int unsigned aw_ticket_reg;
  int unsigned ar_ticket_reg;
  int unsigned aw_wait;
  int unsigned w_wait;
  int unsigned ar_wait;

  always_comb begin
    axi_req_o = '0;
    axi_req_o.aw = aw_reg;
    axi_req_o.aw_valid = aw_valid_reg;
    axi_req_o.w = w_reg;
    axi_req_o.w_valid = w_valid_reg;
    axi_req_o.b_ready = b_ready_reg;
    axi_req_o.ar = ar_reg;
    axi_req_o.ar_valid = ar_valid_reg;
    axi_req_o.r_ready = r_ready_reg;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  // read progress for the clock controller, counting dropped reads as done
  int unsigned reads_finished = 0;
  always @(posedge clk_i) begin
    reads_open_o <= read_open.size();
    reads_done_o <= reads_finished;
  end

  function automatic void finish_ticket(int unsigned ticket, bit was_aborted);
    done[ticket] = 1'b1;
    aborted[ticket] = was_aborted;
    done_cycle[ticket] = cycle;
  endfunction

  function automatic int find_open(ref pending_t open[$], input logic [AxiIdW-1:0] id);
    foreach (open[i]) begin
      if (open[i].id == id) begin
        return i;
      end
    end
    return -1;
  endfunction

  // A reset drops every request taken so far. Requests queued while the reset is still low
  // survive, so a test can present an access in the first cycle after the reset ends.
  function automatic void abort_open();
    foreach (write_open[i]) finish_ticket(write_open[i].ticket, 1'b1);
    foreach (read_open[i]) finish_ticket(read_open[i].ticket, 1'b1);
    reads_finished += read_open.size();
    write_open.delete();
    read_open.delete();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
  endfunction

  bit in_reset = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_reg <= 1'b0;
      w_valid_reg <= 1'b0;
      ar_valid_reg <= 1'b0;
      b_ready_reg <= 1'b0;
      r_ready_reg <= 1'b0;
      aw_wait = 0;
      w_wait = 0;
      ar_wait = 0;
      if (!in_reset) abort_open();
      in_reset = 1'b1;
    end else if (!frozen_i && armed) begin
      int index;
      in_reset = 1'b0;

      // write address
      if (aw_valid_reg && axi_rsp_i.aw_ready) begin
        aw_valid_reg <= 1'b0;
        addr_cycle[aw_ticket_reg] = cycle;
      end
      if (!aw_valid_reg || axi_rsp_i.aw_ready) begin
        if (aw_queue.size() != 0) begin
          if (aw_wait == 0) begin
            addr_item_t item;
            item = aw_queue.pop_front();
            aw_reg <= item.ax;
            aw_valid_reg <= 1'b1;
            aw_ticket_reg = item.ticket;
            presented[item.ticket] = 1'b1;
            aw_wait = $urandom_range(aw_delay_max, 0);
          end else begin
            aw_wait--;
          end
        end
      end

      // write data, never ahead of its own address
      if (w_valid_reg && axi_rsp_i.w_ready) begin
        w_valid_reg <= 1'b0;
        if (!w_first_cycle.exists(w_ticket_reg)) begin
          w_first_cycle[w_ticket_reg] = cycle;
        end
        if (w_reg.last) begin
          w_last_cycle[w_ticket_reg] = cycle;
        end
      end
      if (!w_valid_reg || axi_rsp_i.w_ready) begin
        if (w_queue.size() != 0 && presented.exists(w_queue[0].ticket)) begin
          if (w_wait == 0) begin
            data_item_t item;
            item = w_queue.pop_front();
            w_reg <= item.w;
            w_valid_reg <= 1'b1;
            w_ticket_reg = item.ticket;
            w_wait = $urandom_range(w_delay_max, 0);
          end else begin
            w_wait--;
          end
        end
      end

      // read address
      if (ar_valid_reg && axi_rsp_i.ar_ready) begin
        ar_valid_reg <= 1'b0;
        addr_cycle[ar_ticket_reg] = cycle;
      end
      if (!ar_valid_reg || axi_rsp_i.ar_ready) begin
        if (ar_queue.size() != 0) begin
          if (ar_wait == 0) begin
            addr_item_t item;
            item = ar_queue.pop_front();
            ar_reg <= item.ax;
            ar_valid_reg <= 1'b1;
            ar_ticket_reg = item.ticket;
            presented[item.ticket] = 1'b1;
            ar_wait = $urandom_range(ar_delay_max, 0);
          end else begin
            ar_wait--;
          end
        end
      end

      // write response
      if (axi_rsp_i.b_valid && b_ready_reg) begin
        index = find_open(write_open, axi_rsp_i.b.id);
        if (index < 0 || !w_last_cycle.exists(write_open[index].ticket)) begin
          protocol_errors++;
          $display("ERROR %m at %0t: B id %0h without a completed write", $time, axi_rsp_i.b.id);
        end else begin
          resp[write_open[index].ticket] = axi_rsp_i.b.resp;
          finish_ticket(write_open[index].ticket, 1'b0);
          write_open.delete(index);
        end
      end
      b_ready_reg <= !b_ready_hold_low && ($urandom_range(99, 0) >= b_stall_percent);

      // read data
      if (axi_rsp_i.r_valid) begin
        index = find_open(read_open, axi_rsp_i.r.id);
        if (index >= 0 && !r_first_valid_cycle.exists(read_open[index].ticket)) begin
          r_first_valid_cycle[read_open[index].ticket] = cycle;
        end
      end
      if (axi_rsp_i.r_valid && r_ready_reg) begin
        index = find_open(read_open, axi_rsp_i.r.id);
        if (index < 0) begin
          protocol_errors++;
          $display("ERROR %m at %0t: R id %0h without an open read", $time, axi_rsp_i.r.id);
        end else begin
          int unsigned ticket;
          ticket = read_open[index].ticket;
          rdata[ticket].push_back(axi_rsp_i.r.data);
          rresp[ticket].push_back(axi_rsp_i.r.resp);
          if (axi_rsp_i.r.last != (rdata[ticket].size() == read_open[index].beats)) begin
            protocol_errors++;
            $display("ERROR %m at %0t: RLAST wrong on beat %0d of %0d", $time, rdata[ticket].size(),
                   read_open[index].beats);
          end
          if (rdata[ticket].size() == read_open[index].beats) begin
            resp[ticket] = AxiRespOkay;
            foreach (rresp[ticket][i]) begin
              if (rresp[ticket][i] != AxiRespOkay) begin
                resp[ticket] = rresp[ticket][i];
              end
            end
            finish_ticket(ticket, 1'b0);
            read_open.delete(index);
            reads_finished++;
          end
        end
      end
      r_ready_reg <= r_ready_hold_high || ($urandom_range(99, 0) >= r_stall_percent);
    end
  end

  // requests

  function automatic cmg_axi_ax_t make_ax(logic [AxiIdW-1:0] id, logic [AxiAddrW-1:0] addr,
                                          logic [7:0] len, logic [2:0] size, logic [1:0] burst);
    cmg_axi_ax_t ax;
    ax = '0;
    ax.id = id;
    ax.addr = addr;
    ax.len = len;
    ax.size = size;
    ax.burst = burst;
    return ax;
  endfunction

  function automatic int unsigned write_start(logic [AxiIdW-1:0] id, logic [AxiAddrW-1:0] addr,
                                              logic [7:0] len, logic [2:0] size,
                                              logic [1:0] burst, logic [AxiDataW-1:0] data[$],
                                              logic [AxiStrbW-1:0] strb[$]);
    int unsigned ticket;
    ticket = next_ticket++;
    aw_queue.push_back('{ticket: ticket, ax: make_ax(id, addr, len, size, burst)});
    for (int unsigned beat = 0; beat <= len; beat++) begin
      cmg_axi_w_t w;
      w.data = beat < data.size() ? data[beat] : '0;
      w.strb = beat < strb.size() ? strb[beat] : '1;
      w.last = beat == len;
      w_queue.push_back('{ticket: ticket, w: w});
    end
    write_open.push_back('{ticket: ticket, id: id, beats: len + 1});
    return ticket;
  endfunction

  function automatic int unsigned read_start(logic [AxiIdW-1:0] id, logic [AxiAddrW-1:0] addr,
                                             logic [7:0] len, logic [2:0] size,
                                             logic [1:0] burst);
    int unsigned ticket;
    ticket = next_ticket++;
    ar_queue.push_back('{ticket: ticket, ax: make_ax(id, addr, len, size, burst)});
    read_open.push_back('{ticket: ticket, id: id, beats: len + 1});
    return ticket;
  endfunction

  task automatic wait_done(int unsigned ticket);
    while (!done.exists(ticket)) begin
      @(posedge clk_i);
    end
  endtask

  task automatic write_burst(input logic [AxiIdW-1:0] id, input logic [AxiAddrW-1:0] addr,
                             input logic [7:0] len, input logic [2:0] size,
                             input logic [1:0] burst, input logic [AxiDataW-1:0] data[$],
                             input logic [AxiStrbW-1:0] strb[$], output logic [1:0] b_resp);
    int unsigned ticket;
    ticket = write_start(id, addr, len, size, burst, data, strb);
    wait_done(ticket);
    b_resp = aborted[ticket] ? 2'bxx : resp[ticket];
  endtask

  task automatic read_burst(input logic [AxiIdW-1:0] id, input logic [AxiAddrW-1:0] addr,
                            input logic [7:0] len, input logic [2:0] size,
                            input logic [1:0] burst, output logic [AxiDataW-1:0] data[$],
                            output logic [1:0] r_resp);
    int unsigned ticket;
    ticket = read_start(id, addr, len, size, burst);
    wait_done(ticket);
    data = rdata[ticket];
    r_resp = aborted[ticket] ? 2'bxx : resp[ticket];
  endtask

  task automatic write64(input logic [AxiIdW-1:0] id, input logic [AxiAddrW-1:0] addr,
                         input logic [AxiDataW-1:0] data, output logic [1:0] b_resp);
    write_burst(id, addr, 8'd0, 3'd3, AxiBurstIncr, '{data}, '{8'hff}, b_resp);
  endtask

  task automatic read64(input logic [AxiIdW-1:0] id, input logic [AxiAddrW-1:0] addr,
                        output logic [AxiDataW-1:0] data, output logic [1:0] r_resp);
    logic [AxiDataW-1:0] beats[$];
    read_burst(id, addr, 8'd0, 3'd3, AxiBurstIncr, beats, r_resp);
    data = beats.size() != 0 ? beats[0] : 'x;
  endtask

  // blocking read of a window's WAIT register
  task automatic wait_read(input logic [AxiIdW-1:0] id, input int unsigned window,
                           output logic [AxiDataW-1:0] data, output logic [1:0] r_resp);
    read64(id, AxiAddrW'(window * WindowStride + WinWait), data, r_resp);
  endtask

  function automatic bit idle();
    return aw_queue.size() == 0 && w_queue.size() == 0 && ar_queue.size() == 0 &&
        write_open.size() == 0 && read_open.size() == 0 && !aw_valid_reg && !w_valid_reg &&
        !ar_valid_reg;
  endfunction

  // assertions
  `ifndef SYNTHESIS
  rvalid_stable :
  assert property (@(posedge clk_i) disable iff (!armed || !rst_ni)
      axi_rsp_i.r_valid && !axi_req_o.r_ready |=> axi_rsp_i.r_valid && $stable(axi_rsp_i.r))
  else begin
    protocol_errors++;
    $display("ERROR %m at %0t: R changed before RREADY", $time);
  end

  bvalid_stable :
  assert property (@(posedge clk_i) disable iff (!armed || !rst_ni)
      axi_rsp_i.b_valid && !axi_req_o.b_ready |=> axi_rsp_i.b_valid && $stable(axi_rsp_i.b))
  else begin
    protocol_errors++;
    $display("ERROR %m at %0t: B changed before BREADY", $time);
  end

  never_exokay :
  assert property (@(posedge clk_i) disable iff (!armed || !rst_ni)
      axi_rsp_i.b_valid |-> axi_rsp_i.b.resp != AxiRespExOkay && axi_rsp_i.b.resp != AxiRespDecErr)
  else begin
    protocol_errors++;
    $display("ERROR %m at %0t: B response %0d", $time, axi_rsp_i.b.resp);
  end
  `endif

endmodule

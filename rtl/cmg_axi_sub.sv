module cmg_axi_sub
  import cmg_pkg::*;
#(
    parameter type axi_req_t = cmg_axi_req_t,
    parameter type axi_rsp_t = cmg_axi_rsp_t
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           clear_i,
    input  logic           enable_i,
    input  logic           freeze_i,
    input  axi_req_t       axi_req_i,
    output axi_rsp_t       axi_rsp_o,
    output logic           reg_wr_valid_o,
    input  logic           reg_wr_ready_i,
    output cmg_reg_wr_t    reg_wr_o,
    input  logic           reg_wr_done_i,
    input  logic           reg_wr_err_i,
    output logic           reg_rd_valid_o,
    input  logic           reg_rd_ready_i,
    output cmg_reg_rd_t    reg_rd_o,
    input  logic           reg_rd_rsp_valid_i,
    output logic           reg_rd_rsp_ready_o,
    input  cmg_reg_rdata_t reg_rd_rsp_i,
    output logic           bus_idle_o,
    output logic           bus_valid_o,
    output logic           r_done_o
);

  localparam int unsigned MaxWrites = 4;
  localparam int unsigned ReadBursts = 2;
  localparam int unsigned BeatSlots = 2;
  localparam int unsigned LenW = 8;
  localparam int unsigned SizeW = 3;
  localparam int unsigned OpenW = $clog2(MaxWrites + 1);
  localparam int unsigned LaneW = $clog2(AxiStrbW);
  localparam logic [SizeW-1:0] MaxSize = SizeW'($clog2(AxiStrbW));
  localparam logic [OpenW-1:0] OpenLimit = OpenW'(MaxWrites);

  typedef logic [PageAddrW-1:0] page_addr_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    page_addr_t        addr;
    logic [LenW-1:0]   len;
    logic [SizeW-1:0]  size;
    logic [1:0]        burst;
  } burst_t;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic                last;
    cmg_reg_wr_t access;
  } write_beat_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
  } write_rsp_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [DataW-1:0]  data;
    logic [1:0]        resp;
    logic              last;
  } read_rsp_t;

  // burst address arithmetic
  function automatic page_addr_t next_beat_addr(page_addr_t addr, burst_t head);
    page_addr_t bytes;
    page_addr_t incr;
    page_addr_t wrap_mask;
    bytes = page_addr_t'(1) << head.size;
    incr = (addr & ~(bytes - 1'b1)) + bytes;
    // wrap lengths are 2, 4, 8 or 16 beats, so the container mask needs no adder
    wrap_mask = (page_addr_t'(head.len) << head.size) | (bytes - 1'b1);
    unique case (head.burst)
      AxiBurstFixed: return addr;
      AxiBurstWrap: return (addr & ~wrap_mask) | (incr & wrap_mask);
      default: return incr;
    endcase
  endfunction

  function automatic logic [AxiStrbW-1:0] beat_lanes(page_addr_t addr, logic [SizeW-1:0] size);
    logic [LaneW-1:0] low;
    logic [LaneW-1:0] high;
    logic [AxiStrbW-1:0] lanes;
    low  = addr[LaneW-1:0];
    high = addr[LaneW-1:0] | ((LaneW'(1) << size) - 1'b1);
    for (int unsigned lane = 0; lane < AxiStrbW; lane++) begin
      lanes[lane] = (LaneW'(lane) >= low) && (LaneW'(lane) <= high);
    end
    return lanes;
  endfunction

  function automatic burst_t take_burst(cmg_axi_ax_t ax);
    burst_t result;
    result.id = ax.id;
    result.addr = ax.addr[PageAddrW-1:0];
    result.len = ax.len;
    result.size = (ax.size > MaxSize) ? MaxSize : ax.size;
    result.burst = ax.burst;
    return result;
  endfunction

  logic port_open;

  assign port_open   = enable_i & ~freeze_i & ~clear_i;
  assign bus_valid_o = axi_req_i.aw_valid | axi_req_i.w_valid | axi_req_i.ar_valid;

  // write bursts
  logic               aw_ready;
  logic               aw_push;
  logic               aw_queue_ready;
  logic               aw_head_valid;
  logic               aw_pop;
  burst_t             aw_head;
  logic   [OpenW-1:0] writes_open_q;
  logic               b_pop;

  assign aw_ready = port_open & aw_queue_ready & (writes_open_q != OpenLimit);
  assign aw_push  = axi_req_i.aw_valid & aw_ready;

  cmg_fifo #(
      .data_t(burst_t),
      .Depth (MaxWrites)
  ) u_aw_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (aw_push),
      .in_ready_o (aw_queue_ready),
      .in_data_i  (take_burst(axi_req_i.aw)),
      .out_valid_o(aw_head_valid),
      .out_ready_i(aw_pop),
      .out_data_o (aw_head),
      .count_o    ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_open_q <= '0;
    end else if (clear_i) begin
      writes_open_q <= '0;
    end else if (aw_push && !b_pop) begin
      writes_open_q <= writes_open_q + 1'b1;
    end else if (b_pop && !aw_push) begin
      writes_open_q <= writes_open_q - 1'b1;
    end
  end

  // write beats
  logic                       write_busy_q;
  logic        [    LenW-1:0] write_count_q;
  page_addr_t                 write_addr_q;
  page_addr_t                 w_beat_addr;
  logic                       w_last;
  logic                       w_ready;
  logic                       w_fire;
  logic                       w_room;
  logic                       w_head_valid_q;
  write_beat_t                w_beat;
  write_beat_t                w_head_q;
  logic        [AxiStrbW-1:0] w_lanes;

  assign w_beat_addr = write_busy_q ? write_addr_q : aw_head.addr;
  assign w_last = write_count_q == aw_head.len;
  assign w_ready = port_open & aw_head_valid & w_room;
  assign w_fire = axi_req_i.w_valid & w_ready;
  assign aw_pop = w_fire & w_last;
  assign w_lanes = beat_lanes(w_beat_addr, aw_head.size);

  // the window is decoded from the beat address, which is known before the data
  always_comb begin
    w_beat.id = aw_head.id;
    w_beat.last = w_last;
    w_beat.access.word = w_beat_addr[PageAddrW-1:3];
    w_beat.access.window = '0;
    w_beat.access.window[w_beat_addr[7+:WindowW]] = !w_beat_addr[PageAddrW-1];
    w_beat.access.data = axi_req_i.w.data;
    w_beat.access.strb = axi_req_i.w.strb & w_lanes;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_busy_q  <= 1'b0;
      write_count_q <= '0;
      write_addr_q  <= '0;
    end else if (clear_i) begin
      write_busy_q  <= 1'b0;
      write_count_q <= '0;
    end else if (w_fire) begin
      if (w_last) begin
        write_busy_q  <= 1'b0;
        write_count_q <= '0;
      end else begin
        write_busy_q  <= 1'b1;
        write_count_q <= write_count_q + 1'b1;
        write_addr_q  <= next_beat_addr(w_beat_addr, aw_head);
      end
    end
  end

  // Two beat registers toward the core, so that WREADY does not wait on reg_wr_ready_i. The core
  // reads the head register directly, because its decode has no time for a read multiplexer.
  logic w_head_pop;
  logic w_spare_valid_q;
  write_beat_t w_spare_q;

  assign w_room = ~w_spare_valid_q;
  assign w_head_pop = reg_wr_valid_o & reg_wr_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_head_valid_q  <= 1'b0;
      w_spare_valid_q <= 1'b0;
    end else if (clear_i) begin
      w_head_valid_q  <= 1'b0;
      w_spare_valid_q <= 1'b0;
    end else begin
      w_head_valid_q  <= w_spare_valid_q | w_fire | (w_head_valid_q & ~w_head_pop);
      w_spare_valid_q <= w_spare_valid_q ? ~w_head_pop : w_fire & w_head_valid_q & ~w_head_pop;
    end
  end

  // a register that is empty or being emptied takes whatever is offered, and its valid bit
  // says whether that was a beat
  always_ff @(posedge clk_i) begin
    if (!w_head_valid_q || w_head_pop) begin
      w_head_q <= w_spare_valid_q ? w_spare_q : w_beat;
    end
    if (!w_spare_valid_q) begin
      w_spare_q <= w_beat;
    end
  end

  assign reg_wr_valid_o = w_head_valid_q & ~clear_i;
  assign reg_wr_o = w_head_q.access;

  // write completion and B
  logic                    done_due_q;
  logic                    done_last_q;
  logic       [AxiIdW-1:0] done_id_q;
  logic                    burst_err_q;
  logic                    burst_err;
  logic                    b_push;
  logic                    b_queue_ready;
  logic                    b_head_valid;
  logic                    b_valid;
  write_rsp_t              b_entry;
  write_rsp_t              b_head;

  assign burst_err = burst_err_q | reg_wr_err_i;
  assign b_push = done_due_q & done_last_q & ~clear_i;
  assign b_entry.id = done_id_q;
  assign b_entry.resp = burst_err ? AxiRespSlvErr : AxiRespOkay;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_due_q  <= 1'b0;
      done_last_q <= 1'b0;
      done_id_q   <= '0;
      burst_err_q <= 1'b0;
    end else if (clear_i) begin
      done_due_q  <= 1'b0;
      done_last_q <= 1'b0;
      burst_err_q <= 1'b0;
    end else begin
      done_due_q <= reg_wr_valid_o & reg_wr_ready_i;
      if (reg_wr_valid_o && reg_wr_ready_i) begin
        done_last_q <= w_head_q.last;
        done_id_q   <= w_head_q.id;
      end
      if (done_due_q) begin
        burst_err_q <= done_last_q ? 1'b0 : burst_err;
      end
    end
  end

  cmg_fifo #(
      .data_t(write_rsp_t),
      .Depth (MaxWrites)
  ) u_b_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (b_push),
      .in_ready_o (b_queue_ready),
      .in_data_i  (b_entry),
      .out_valid_o(b_head_valid),
      .out_ready_i(b_pop),
      .out_data_o (b_head),
      .count_o    ()
  );

  assign b_valid = b_head_valid & ~freeze_i & ~clear_i;
  assign b_pop   = b_valid & axi_req_i.b_ready;

  // read bursts
  logic   ar_ready;
  logic   ar_push;
  logic   ar_queue_ready;
  logic   ar_head_valid;
  logic   ar_pop;
  burst_t ar_head;

  assign ar_ready = port_open & ar_queue_ready;
  assign ar_push  = axi_req_i.ar_valid & ar_ready;

  cmg_fifo #(
      .data_t(burst_t),
      .Depth (ReadBursts)
  ) u_ar_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (ar_push),
      .in_ready_o (ar_queue_ready),
      .in_data_i  (take_burst(axi_req_i.ar)),
      .out_valid_o(ar_head_valid),
      .out_ready_i(ar_pop),
      .out_data_o (ar_head),
      .count_o    ()
  );

  // read beats, one outstanding on the register bus
  logic                    read_busy_q;
  logic       [  LenW-1:0] read_count_q;
  page_addr_t              read_addr_q;
  page_addr_t              r_beat_addr;
  logic                    r_last;
  logic                    read_issue;
  logic                    read_owed_q;
  logic                    read_owed_last_q;
  logic       [AxiIdW-1:0] read_owed_id_q;
  logic                    read_rsp_fire;
  logic                    r_slot_ready;
  logic                    r_slot_valid;
  logic                    r_valid;
  logic                    r_pop;
  read_rsp_t               r_entry;
  read_rsp_t               r_slot;

  assign r_beat_addr = read_busy_q ? read_addr_q : ar_head.addr;
  assign r_last = read_count_q == ar_head.len;

  // An R slot is free before issue, so a response is never refused. The next read waits for
  // the response of the last one, which limits reads to one beat every two cycles.
  assign reg_rd_valid_o = ar_head_valid & ~read_owed_q & r_slot_ready & ~clear_i;
  assign reg_rd_o.word = r_beat_addr[PageAddrW-1:3];
  assign read_issue = reg_rd_valid_o & reg_rd_ready_i;
  assign ar_pop = read_issue & r_last;

  // responses with no read owed (after a clear) are drained and dropped
  assign reg_rd_rsp_ready_o = 1'b1;
  assign read_rsp_fire = reg_rd_rsp_valid_i & read_owed_q & ~clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q      <= 1'b0;
      read_count_q     <= '0;
      read_addr_q      <= '0;
      read_owed_q      <= 1'b0;
      read_owed_last_q <= 1'b0;
      read_owed_id_q   <= '0;
    end else if (clear_i) begin
      read_busy_q  <= 1'b0;
      read_count_q <= '0;
      read_owed_q  <= 1'b0;
    end else begin
      if (read_issue) begin
        read_owed_q      <= 1'b1;
        read_owed_last_q <= r_last;
        read_owed_id_q   <= ar_head.id;
        if (r_last) begin
          read_busy_q  <= 1'b0;
          read_count_q <= '0;
        end else begin
          read_busy_q  <= 1'b1;
          read_count_q <= read_count_q + 1'b1;
          read_addr_q  <= next_beat_addr(r_beat_addr, ar_head);
        end
      end else if (read_rsp_fire) begin
        read_owed_q <= 1'b0;
      end
    end
  end

  assign r_entry.id   = read_owed_id_q;
  assign r_entry.data = reg_rd_rsp_i.data;
  assign r_entry.resp = reg_rd_rsp_i.err ? AxiRespSlvErr : AxiRespOkay;
  assign r_entry.last = read_owed_last_q;

  cmg_fifo #(
      .data_t(read_rsp_t),
      .Depth (BeatSlots)
  ) u_r_slot (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (read_rsp_fire),
      .in_ready_o (r_slot_ready),
      .in_data_i  (r_entry),
      .out_valid_o(r_slot_valid),
      .out_ready_i(r_pop),
      .out_data_o (r_slot),
      .count_o    ()
  );

  // freeze may drop RVALID before RREADY when wait_ack rises after a cancelled entry, and the
  // beat stays in the slot until wait_ack falls
  assign r_valid  = r_slot_valid & ~freeze_i & ~clear_i;
  assign r_pop    = r_valid & axi_req_i.r_ready;
  assign r_done_o = r_pop;

  // port outputs
  always_comb begin
    axi_rsp_o          = '0;
    axi_rsp_o.aw_ready = aw_ready;
    axi_rsp_o.w_ready  = w_ready;
    axi_rsp_o.b_valid  = b_valid;
    axi_rsp_o.b.id     = b_head.id;
    axi_rsp_o.b.resp   = b_head.resp;
    axi_rsp_o.ar_ready = ar_ready;
    axi_rsp_o.r_valid  = r_valid;
    axi_rsp_o.r.id     = r_slot.id;
    axi_rsp_o.r.data   = r_slot.data;
    axi_rsp_o.r.resp   = r_slot.resp;
    axi_rsp_o.r.last   = r_slot.last;
  end

  assign bus_idle_o = ~bus_valid_o & (writes_open_q == '0) & ~ar_head_valid & ~r_slot_valid;

  // assertions
`ifndef SYNTHESIS
  a_freeze_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    freeze_i |-> !(aw_ready || w_ready || ar_ready || b_valid || r_valid));

  a_clear_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_i |-> !(aw_ready || w_ready || ar_ready || b_valid || r_valid
                  || reg_wr_valid_o || reg_rd_valid_o));

  a_enable_holds_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !enable_i |-> !(aw_ready || w_ready || ar_ready));

  a_b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid && !axi_req_i.b_ready |=> freeze_i || clear_i
                                      || (b_valid && $stable(
      axi_rsp_o.b
  )));

  a_r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid && !axi_req_i.r_ready |=> freeze_i || clear_i
                                      || (r_valid && $stable(
      axi_rsp_o.r
  )));

  a_wlast_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire |-> axi_req_i.w.last == w_last);

  a_spare_behind_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_spare_valid_q |-> w_head_valid_q);

  a_window_decode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reg_wr_valid_o |-> reg_wr_o.window == (reg_wr_o.word[RegWordW-1] ? '0 :
                                           NumWindows'(1) << reg_wr_o.word[4+:WindowW]));

  a_w_reaches_core :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_fire && !w_head_valid_q |=> reg_wr_valid_o || clear_i);

  a_reg_wr_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reg_wr_valid_o && !reg_wr_ready_i |=> clear_i || (reg_wr_valid_o && $stable(
      reg_wr_o
  )));

  a_wr_done_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i |-> reg_wr_done_i == done_due_q);

  a_one_read_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_rd_valid_o |-> !read_owed_q);

  a_reg_rd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reg_rd_valid_o && !reg_rd_ready_i |=> clear_i || (reg_rd_valid_o && $stable(
      reg_rd_o
  )));

  a_rsp_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reg_rd_rsp_valid_i && !clear_i |-> read_owed_q);

  a_b_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_push |-> b_queue_ready);

  a_r_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_rsp_fire |-> r_slot_ready);

  a_writes_open_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_open_q <= OpenLimit);
`endif

endmodule

module front_tb;
  import cmg_pkg::*;

  localparam int unsigned Words = 512;
  localparam int unsigned PageBytes = 4096;
  localparam logic [DataW-1:0] PendingToken = DataW'(StPending);

  typedef struct packed {
    int unsigned era;
    int unsigned gap;
    cmg_axi_ax_t ax;
  } ax_item_t;

  typedef struct packed {
    int unsigned era;
    int unsigned gap;
    cmg_axi_w_t  w;
  } w_item_t;

  typedef struct packed {
    int unsigned       era;
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
  } b_expect_t;

  typedef struct packed {
    int unsigned       era;
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
    logic              last;
    logic              wait_beat;
  } r_expect_t;

  typedef struct packed {
    int unsigned         era;
    logic [RegWordW-1:0] word;
    logic [DataW-1:0]    data;
    logic [AxiStrbW-1:0] strb;
  } wr_expect_t;

  typedef struct packed {
    int unsigned         era;
    logic [RegWordW-1:0] word;
  } rd_expect_t;

  // clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // design under test
  logic           clear;
  logic           enable;
  logic           irq;
  cmg_axi_req_t   m_req;
  cmg_axi_rsp_t   s_rsp;
  logic           reg_wr_valid;
  logic           reg_wr_ready;
  cmg_reg_wr_t    reg_wr;
  logic           reg_wr_done;
  logic           reg_wr_err;
  logic           reg_rd_valid;
  logic           reg_rd_ready;
  cmg_reg_rd_t    reg_rd;
  logic           reg_rd_rsp_valid;
  logic           reg_rd_rsp_ready;
  cmg_reg_rdata_t reg_rd_rsp;
  logic           bus_idle;
  logic           bus_valid;
  logic           r_done;
  logic           wait_held;
  logic           wait_req;
  logic           wake;
  logic           freeze;
  logic           wait_ack;
  logic           core_run;
  int unsigned    ack_latency;
  int unsigned    stop_latency;
  int unsigned    restart_latency;
  int unsigned    drop_latency;
  int unsigned    stop_count;

  cmg_axi_sub #(
      .axi_req_t(cmg_axi_req_t),
      .axi_rsp_t(cmg_axi_rsp_t)
  ) u_axi_sub (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .clear_i           (clear),
      .enable_i          (enable),
      .freeze_i          (freeze),
      .axi_req_i         (m_req),
      .axi_rsp_o         (s_rsp),
      .reg_wr_valid_o    (reg_wr_valid),
      .reg_wr_ready_i    (reg_wr_ready),
      .reg_wr_o          (reg_wr),
      .reg_wr_done_i     (reg_wr_done),
      .reg_wr_err_i      (reg_wr_err),
      .reg_rd_valid_o    (reg_rd_valid),
      .reg_rd_ready_i    (reg_rd_ready),
      .reg_rd_o          (reg_rd),
      .reg_rd_rsp_valid_i(reg_rd_rsp_valid),
      .reg_rd_rsp_ready_o(reg_rd_rsp_ready),
      .reg_rd_rsp_i      (reg_rd_rsp),
      .bus_idle_o        (bus_idle),
      .bus_valid_o       (bus_valid),
      .r_done_o          (r_done)
  );

  cmg_gate_ctl u_gate_ctl (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .clear_i    (clear),
      .wait_held_i(wait_held),
      .irq_i      (irq),
      .bus_idle_i (bus_idle),
      .bus_valid_i(bus_valid),
      .r_done_i   (r_done),
      .wait_ack_i (wait_ack),
      .wait_req_o (wait_req),
      .wake_o     (wake),
      .freeze_o   (freeze)
  );

  front_clock_model u_clock_model (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .wait_req_i       (wait_req),
      .wake_i           (wake),
      .ack_latency_i    (ack_latency),
      .stop_latency_i   (stop_latency),
      .restart_latency_i(restart_latency),
      .drop_latency_i   (drop_latency),
      .wait_ack_o       (wait_ack),
      .core_run_o       (core_run),
      .stop_count_o     (stop_count)
  );

  logic any_valid;

  assign any_valid = m_req.aw_valid || m_req.w_valid || m_req.ar_valid;

  // knobs
  string                      test_name;
  int unsigned                seed;
  int unsigned                max_cycles;
  int unsigned                bready_pct;
  int unsigned                rready_pct;
  bit                         rready_hold;
  int unsigned                wr_ready_pct;
  int unsigned                rd_ready_pct;
  int unsigned                rsp_delay_max;
  bit                         wait_enable;
  int unsigned                wait_hold_min;
  int unsigned                wait_hold_max;
  logic        [RegWordW-1:0] wait_word;
  bit                         err_word                [Words];

  // reference and core memories
  logic        [   DataW-1:0] model_mem               [Words];
  logic        [   DataW-1:0] core_mem                [Words];

  // queues shared by the tasks and the models
  ax_item_t                   aw_queue                [    $];
  w_item_t                    w_queue                 [    $];
  ax_item_t                   ar_queue                [    $];
  b_expect_t                  b_expect                [    $];
  r_expect_t                  r_expect                [    $];
  wr_expect_t                 wr_expect               [    $];
  rd_expect_t                 rd_expect               [    $];
  logic        [   DataW-1:0] rd_data_expect          [    $];
  int unsigned                era;
  logic                       clear_q;
  logic                       clear_edge;

  // statistics
  int unsigned                b_count = 0;
  int unsigned                r_count = 0;
  int unsigned                held_done_requested = 0;
  int unsigned                held_done_acked = 0;
  int unsigned                held_done_stopped = 0;
  int unsigned                held_irq_stopped = 0;
  int unsigned                valid_under_ack = 0;
  int unsigned                clear_under_ack = 0;
  int unsigned                entry_cancels = 0;
  int unsigned                first_cycle_access = 0;
  int unsigned                r_withdrawn = 0;
  int unsigned                cycle;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return $urandom_range(high, low);
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // burst arithmetic after the AXI specification pseudo code
  function automatic longint unsigned beat_address(longint unsigned start, int unsigned beat,
                                                   int unsigned len, int unsigned size,
                                                   logic [1:0] burst);
    longint unsigned number_bytes;
    longint unsigned aligned;
    longint unsigned wrap_bytes;
    longint unsigned lower;
    longint unsigned address;
    number_bytes = longint'(1) << size;
    aligned = (start / number_bytes) * number_bytes;
    if (burst == AxiBurstFixed) begin
      return start;
    end
    if (beat == 0) begin
      return start;
    end
    address = aligned + beat * number_bytes;
    if (burst == AxiBurstWrap) begin
      wrap_bytes = number_bytes * (len + 1);
      lower = (start / wrap_bytes) * wrap_bytes;
      if (address >= lower + wrap_bytes) begin
        address = address - wrap_bytes;
      end
    end
    return address;
  endfunction

  function automatic logic [AxiStrbW-1:0] active_lanes(longint unsigned address, int unsigned size);
    longint unsigned number_bytes;
    longint unsigned aligned;
    longint unsigned lower;
    longint unsigned upper;
    logic [AxiStrbW-1:0] lanes;
    number_bytes = longint'(1) << size;
    aligned = (address / number_bytes) * number_bytes;
    lower = address - (address / AxiStrbW) * AxiStrbW;
    upper = aligned + number_bytes - 1 - (address / AxiStrbW) * AxiStrbW;
    for (int unsigned lane = 0; lane < AxiStrbW; lane++) begin
      lanes[lane] = (lane >= lower) && (lane <= upper);
    end
    return lanes;
  endfunction

  function automatic logic [RegWordW-1:0] word_of(longint unsigned address);
    return RegWordW'((address % PageBytes) / AxiStrbW);
  endfunction

  // transfers
  task automatic send_write(input logic [AxiIdW-1:0] id, input logic [AxiAddrW-1:0] addr,
                            input int unsigned len, input int unsigned size,
                            input logic [1:0] burst, input int unsigned aw_gap,
                            input int unsigned w_gap_max);
    ax_item_t                       aw_item;
    w_item_t                        w_item;
    wr_expect_t                     wr_item;
    b_expect_t                      b_item;
    longint unsigned                address;
    logic                           any_err;
    logic            [AxiStrbW-1:0] lanes;
    any_err = 1'b0;
    aw_item = '0;
    aw_item.era = era;
    aw_item.gap = aw_gap;
    aw_item.ax.id = id;
    aw_item.ax.addr = addr;
    aw_item.ax.len = 8'(len);
    aw_item.ax.size = 3'(size);
    aw_item.ax.burst = burst;
    aw_item.ax.lock = chance(10);
    aw_item.ax.cache = 4'($urandom);
    aw_item.ax.prot = 3'($urandom);
    for (int unsigned beat = 0; beat <= len; beat++) begin
      address = beat_address(addr, beat, len, size, burst);
      lanes = active_lanes(address, size);
      w_item = '0;
      w_item.era = era;
      w_item.gap = pick(0, w_gap_max);
      w_item.w.data = {$urandom, $urandom};
      if (chance(60)) begin
        w_item.w.strb = lanes;
      end else begin
        w_item.w.strb = lanes & AxiStrbW'($urandom);
      end
      w_item.w.last = beat == len;
      w_queue.push_back(w_item);
      wr_item.era  = era;
      wr_item.word = word_of(address);
      wr_item.data = w_item.w.data;
      wr_item.strb = w_item.w.strb;
      wr_expect.push_back(wr_item);
      if (err_word[wr_item.word]) begin
        any_err = 1'b1;
      end
    end
    aw_queue.push_back(aw_item);
    b_item.era  = era;
    b_item.id   = id;
    b_item.resp = any_err ? AxiRespSlvErr : AxiRespOkay;
    b_expect.push_back(b_item);
  endtask

  task automatic send_read(input logic [AxiIdW-1:0] id, input logic [AxiAddrW-1:0] addr,
                           input int unsigned len, input int unsigned size, input logic [1:0] burst,
                           input int unsigned ar_gap);
    ax_item_t        ar_item;
    rd_expect_t      rd_item;
    r_expect_t       r_item;
    longint unsigned address;
    ar_item = '0;
    ar_item.era = era;
    ar_item.gap = ar_gap;
    ar_item.ax.id = id;
    ar_item.ax.addr = addr;
    ar_item.ax.len = 8'(len);
    ar_item.ax.size = 3'(size);
    ar_item.ax.burst = burst;
    ar_item.ax.lock = chance(10);
    for (int unsigned beat = 0; beat <= len; beat++) begin
      address = beat_address(addr, beat, len, size, burst);
      rd_item.era = era;
      rd_item.word = word_of(address);
      rd_expect.push_back(rd_item);
      r_item.era = era;
      r_item.id = id;
      r_item.last = beat == len;
      r_item.resp = err_word[rd_item.word] ? AxiRespSlvErr : AxiRespOkay;
      r_item.wait_beat = wait_enable && rd_item.word == wait_word;
      r_expect.push_back(r_item);
    end
    ar_queue.push_back(ar_item);
  endtask

  // legal burst inside one 4 KiB page
  task automatic random_burst(output logic [AxiAddrW-1:0] addr, output int unsigned len,
                              output int unsigned size, output logic [1:0] burst,
                              input int unsigned long_pct);
    int unsigned bytes;
    int unsigned span;
    int unsigned offset;
    size  = pick(0, 3);
    bytes = 1 << size;
    unique case (pick(
        0, 2
    ))
      0: burst = AxiBurstFixed;
      1: burst = AxiBurstIncr;
      default: burst = AxiBurstWrap;
    endcase
    if (burst == AxiBurstWrap) begin
      len = (2 << pick(0, 3)) - 1;
    end else if (chance(long_pct)) begin
      len = pick(16, 255);
    end else begin
      len = pick(0, 15);
    end
    if (burst == AxiBurstIncr) begin
      span   = (len + 1) * bytes;
      offset = pick(0, (PageBytes - span) / bytes) * bytes;
      if (chance(30)) begin
        offset = offset + pick(0, bytes - 1);
      end
    end else if (burst == AxiBurstWrap) begin
      offset = pick(0, PageBytes / bytes - 1) * bytes;
    end else begin
      offset = pick(0, PageBytes - 1);
      if (chance(50)) begin
        offset = offset & ~(bytes - 1);
      end
    end
    addr = {AxiAddrW'($urandom) & ~AxiAddrW'(PageBytes - 1)} | AxiAddrW'(offset);
  endtask

  task automatic random_write(input int unsigned aw_gap_max, input int unsigned w_gap_max,
                              input int unsigned long_pct);
    logic [AxiAddrW-1:0] addr;
    int unsigned len;
    int unsigned size;
    logic [1:0] burst;
    random_burst(addr, len, size, burst, long_pct);
    send_write(AxiIdW'($urandom), addr, len, size, burst, pick(0, aw_gap_max), w_gap_max);
  endtask

  task automatic random_read(input int unsigned ar_gap_max, input int unsigned long_pct);
    logic [AxiAddrW-1:0] addr;
    int unsigned len;
    int unsigned size;
    logic [1:0] burst;
    random_burst(addr, len, size, burst, long_pct);
    send_read(AxiIdW'($urandom), addr, len, size, burst, pick(0, ar_gap_max));
  endtask

  task automatic wait_read(input int unsigned ar_gap);
    send_read(AxiIdW'($urandom), AxiAddrW'({$urandom} & ~32'hFFF) | AxiAddrW'(wait_word) << 3, 0, 3,
              AxiBurstIncr, ar_gap);
  endtask

  function automatic logic [AxiAddrW-1:0] plain_addr();
    logic [RegWordW-1:0] word;
    do begin
      word = RegWordW'($urandom);
    end while (word == wait_word || err_word[word]);
    return AxiAddrW'(word) << 3;
  endfunction

  function automatic bit all_done();
    return aw_queue.size() == 0 && w_queue.size() == 0 && ar_queue.size() == 0
        && b_expect.size() == 0 && r_expect.size() == 0 && wr_expect.size() == 0
        && rd_expect.size() == 0 && !m_req.aw_valid && !m_req.w_valid && !m_req.ar_valid
        && !wait_held && !wait_req && !wait_ack && !wake && core_run;
  endfunction

  task automatic wait_drained(input int unsigned limit, input string what);
    int unsigned waited;
    waited = 0;
    while (!all_done()) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        $display("queues aw %0d w %0d ar %0d b %0d r %0d wr %0d rd %0d", aw_queue.size(),
                 w_queue.size(), ar_queue.size(), b_expect.size(), r_expect.size(),
                 wr_expect.size(), rd_expect.size());
        $display("held %0b req %0b ack %0b wake %0b run %0b", wait_held, wait_req, wait_ack, wake,
                 core_run);
        fail($sformatf("%s stuck for %0d cycles", what, limit));
      end
    end
  endtask

  task automatic check_memory();
    for (int unsigned word = 0; word < Words; word++) begin
      if (core_mem[word] !== model_mem[word]) begin
        fail($sformatf("word %0d holds %h, model %h", word, core_mem[word], model_mem[word]));
      end
    end
  endtask

  task automatic set_latencies(input int unsigned ack, input int unsigned stop,
                               input int unsigned restart, input int unsigned drop);
    ack_latency = ack;
    stop_latency = stop;
    restart_latency = restart;
    drop_latency = drop;
  endtask

  task automatic random_latencies();
    set_latencies(pick(0, 3), pick(0, 3), pick(0, 3), pick(0, 3));
  endtask

  task automatic mark_errors(input int unsigned count);
    int unsigned word;
    for (int unsigned i = 0; i < count; i++) begin
      do begin
        word = pick(0, Words - 1);
      end while (word == wait_word);
      err_word[word] = 1'b1;
    end
  endtask

  // staged access that the master presents from the first clear edge on
  task automatic clear_pulse(input int unsigned length);
    @(negedge clk);
    era++;
    send_write(AxiIdW'($urandom), plain_addr(), 0, 3, AxiBurstIncr, 0, 0);
    send_read(AxiIdW'($urandom), plain_addr(), 0, 3, AxiBurstIncr, 0);
    if (wait_ack) begin
      clear_under_ack++;
    end
    clear = 1'b1;
    repeat (length) @(negedge clk);
    clear = 1'b0;
  endtask

  // register bus responder standing in for the agent core
  bit                         rd_busy;
  bit                         rd_held;
  bit                         rd_token;
  int unsigned                rd_left;
  int unsigned                irq_delay;

  // the agent core lowers wait_held at the response or one cycle after its handshake
  bit                         held_drop_late;
  bit                         held_drop_next;
  logic        [RegWordW-1:0] rd_word;

  assign clear_edge = clear && !clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    wr_expect_t exp_wr;
    rd_expect_t exp_rd;
    logic       finish;
    logic       err;
    if (!rst_n) begin
      reg_wr_ready <= 1'b0;
      reg_wr_done <= 1'b0;
      reg_wr_err <= 1'b0;
      reg_rd_ready <= 1'b0;
      reg_rd_rsp_valid <= 1'b0;
      reg_rd_rsp <= '0;
      wait_held <= 1'b0;
      rd_busy = 1'b0;
      rd_held = 1'b0;
      held_drop_next = 1'b0;
    end else if (clear_edge) begin
      while (wr_expect.size() != 0 && wr_expect[0].era != era) begin
        void'(wr_expect.pop_front());
      end
      while (rd_expect.size() != 0 && rd_expect[0].era != era) begin
        void'(rd_expect.pop_front());
      end
      rd_data_expect.delete();
      reg_wr_ready <= 1'b0;
      reg_wr_done <= 1'b0;
      reg_wr_err <= 1'b0;
      reg_rd_ready <= 1'b0;
      reg_rd_rsp_valid <= 1'b0;
      wait_held <= 1'b0;
      rd_busy = 1'b0;
      rd_held = 1'b0;
      held_drop_next = 1'b0;
    end else begin
      // writes
      reg_wr_done <= 1'b0;
      reg_wr_err  <= 1'b0;
      if (reg_wr_valid && reg_wr_ready) begin
        if (wr_expect.size() == 0 || wr_expect[0].era != era) begin
          fail($sformatf("unexpected register write to word %0d", reg_wr.word));
        end
        exp_wr = wr_expect.pop_front();
        if (reg_wr.word != exp_wr.word || reg_wr.strb != exp_wr.strb) begin
          fail($sformatf(
               "register write word %0d strb %b, expected word %0d strb %b",
               reg_wr.word,
               reg_wr.strb,
               exp_wr.word,
               exp_wr.strb
               ));
        end
        // the window of a window register, one-hot, and none for a page register
        if (reg_wr.window != (exp_wr.word >= RegWordW'(PageIrqStatus >> 3) ? '0 :
                              NumWindows'(1) << (exp_wr.word / (WindowStride / 8)))) begin
          fail($sformatf("register write word %0d selects windows %b", reg_wr.word, reg_wr.window));
        end
        for (int unsigned lane = 0; lane < AxiStrbW; lane++) begin
          if (exp_wr.strb[lane]) begin
            if (reg_wr.data[lane*8+:8] != exp_wr.data[lane*8+:8]) begin
              fail($sformatf(
                   "register write word %0d data %h, expected %h",
                   reg_wr.word,
                   reg_wr.data,
                   exp_wr.data
                   ));
            end
            if (!err_word[exp_wr.word]) begin
              model_mem[exp_wr.word][lane*8+:8] = exp_wr.data[lane*8+:8];
              core_mem[reg_wr.word][lane*8+:8]  = reg_wr.data[lane*8+:8];
            end
          end
        end
        reg_wr_done <= 1'b1;
        reg_wr_err  <= err_word[reg_wr.word];
      end
      reg_wr_ready <= chance(wr_ready_pct);

      // read completion
      if (reg_rd_rsp_valid && reg_rd_rsp_ready) begin
        reg_rd_rsp_valid <= 1'b0;
      end
      if (held_drop_next) begin
        wait_held <= 1'b0;
        held_drop_next = 1'b0;
      end
      finish = 1'b0;
      if (rd_busy) begin
        if (rd_held && rd_left == 0) begin
          finish = 1'b1;
          if (!core_run) begin
            held_done_stopped++;
          end else if (wait_ack) begin
            held_done_acked++;
          end else if (wait_req) begin
            held_done_requested++;
          end
        end else if (rd_held && irq && irq_delay == 0) begin
          finish   = 1'b1;
          rd_token = 1'b1;
          if (!core_run) begin
            held_irq_stopped++;
          end
        end else if (rd_held && irq) begin
          irq_delay--;
          rd_left--;
        end else if (rd_left == 0) begin
          finish = 1'b1;
        end else begin
          rd_left--;
        end
      end
      if (finish) begin
        err = err_word[rd_word];
        reg_rd_rsp_valid <= 1'b1;
        reg_rd_rsp.err   <= err;
        if (err) begin
          reg_rd_rsp.data <= '0;
          rd_data_expect.push_back('0);
        end else if (rd_token) begin
          reg_rd_rsp.data <= PendingToken;
          rd_data_expect.push_back(PendingToken);
        end else begin
          reg_rd_rsp.data <= core_mem[rd_word];
          rd_data_expect.push_back(model_mem[rd_word]);
        end
        if (rd_held && held_drop_late) begin
          held_drop_next = 1'b1;
        end else begin
          wait_held <= 1'b0;
        end
        rd_busy = 1'b0;
        rd_held = 1'b0;
      end

      // read acceptance
      if (reg_rd_valid && reg_rd_ready) begin
        if (rd_busy || reg_rd_rsp_valid) begin
          fail("second read issued while one is outstanding");
        end
        if (rd_expect.size() == 0 || rd_expect[0].era != era) begin
          fail($sformatf("unexpected register read of word %0d", reg_rd.word));
        end
        exp_rd = rd_expect.pop_front();
        if (reg_rd.word != exp_rd.word) begin
          fail($sformatf("register read of word %0d, expected %0d", reg_rd.word, exp_rd.word));
        end
        rd_busy  = 1'b1;
        rd_word  = reg_rd.word;
        rd_token = 1'b0;
        rd_held  = 1'b0;
        if (wait_enable && reg_rd.word == wait_word) begin
          if (irq) begin
            rd_token = 1'b1;
            rd_left  = pick(0, rsp_delay_max);
          end else begin
            rd_held = 1'b1;
            rd_left = pick(wait_hold_min, wait_hold_max);
            irq_delay = pick(0, 4);
            held_drop_late = chance(50);
            wait_held <= 1'b1;
          end
        end else begin
          rd_left = pick(0, rsp_delay_max);
        end
        reg_rd_ready <= 1'b0;
      end else begin
        reg_rd_ready <= !rd_busy && !finish && chance(rd_ready_pct);
      end
    end
  end

  // core AXI master, frozen while the core clock is stopped
  int unsigned aw_gap;
  int unsigned w_gap;
  int unsigned ar_gap;

  always @(posedge clk or negedge rst_n) begin
    b_expect_t exp_b;
    r_expect_t exp_r;
    logic [DataW-1:0] exp_data;
    if (!rst_n) begin
      m_req <= '0;
      aw_gap = 0;
      w_gap  = 0;
      ar_gap = 0;
    end else begin
      if (clear_edge) begin
        while (aw_queue.size() != 0 && aw_queue[0].era != era) begin
          void'(aw_queue.pop_front());
        end
        while (w_queue.size() != 0 && w_queue[0].era != era) begin
          void'(w_queue.pop_front());
        end
        while (ar_queue.size() != 0 && ar_queue[0].era != era) begin
          void'(ar_queue.pop_front());
        end
        while (b_expect.size() != 0 && b_expect[0].era != era) begin
          void'(b_expect.pop_front());
        end
        while (r_expect.size() != 0 && r_expect[0].era != era) begin
          void'(r_expect.pop_front());
        end
        m_req.aw_valid <= 1'b0;
        m_req.w_valid  <= 1'b0;
        m_req.ar_valid <= 1'b0;
      end

      if (core_run) begin
        // write address
        if (clear_edge || !m_req.aw_valid || s_rsp.aw_ready) begin
          if (aw_queue.size() != 0 && aw_queue[0].era == era && aw_gap >= aw_queue[0].gap) begin
            m_req.aw <= aw_queue[0].ax;
            m_req.aw_valid <= 1'b1;
            void'(aw_queue.pop_front());
            aw_gap = 0;
          end else begin
            m_req.aw_valid <= 1'b0;
            aw_gap++;
          end
        end

        // write data
        if (clear_edge || !m_req.w_valid || s_rsp.w_ready) begin
          if (w_queue.size() != 0 && w_queue[0].era == era && w_gap >= w_queue[0].gap) begin
            m_req.w <= w_queue[0].w;
            m_req.w_valid <= 1'b1;
            void'(w_queue.pop_front());
            w_gap = 0;
          end else begin
            m_req.w_valid <= 1'b0;
            w_gap++;
          end
        end

        // read address
        if (clear_edge || !m_req.ar_valid || s_rsp.ar_ready) begin
          if (ar_queue.size() != 0 && ar_queue[0].era == era && ar_gap >= ar_queue[0].gap) begin
            m_req.ar <= ar_queue[0].ax;
            m_req.ar_valid <= 1'b1;
            void'(ar_queue.pop_front());
            ar_gap = 0;
          end else begin
            m_req.ar_valid <= 1'b0;
            ar_gap++;
          end
        end

        // write response
        if (m_req.b_ready && s_rsp.b_valid) begin
          if (b_expect.size() == 0 || b_expect[0].era != era) begin
            fail($sformatf("unexpected B id %h", s_rsp.b.id));
          end
          exp_b = b_expect.pop_front();
          if (s_rsp.b.id != exp_b.id || s_rsp.b.resp != exp_b.resp) begin
            fail($sformatf(
                 "B id %h resp %0d, expected id %h resp %0d",
                 s_rsp.b.id,
                 s_rsp.b.resp,
                 exp_b.id,
                 exp_b.resp
                 ));
          end
          b_count++;
        end
        m_req.b_ready <= chance(bready_pct);

        // read data
        if (m_req.r_ready && s_rsp.r_valid) begin
          if (r_expect.size() == 0 || r_expect[0].era != era || rd_data_expect.size() == 0) begin
            fail($sformatf("unexpected R id %h", s_rsp.r.id));
          end
          exp_r = r_expect.pop_front();
          exp_data = rd_data_expect.pop_front();
          if (s_rsp.r.id != exp_r.id || s_rsp.r.resp != exp_r.resp
              || s_rsp.r.last != exp_r.last || s_rsp.r.data != exp_data) begin
            fail($sformatf(
                 "R id %h resp %0d last %0b data %h, expected id %h resp %0d last %0b data %h",
                 s_rsp.r.id,
                 s_rsp.r.resp,
                 s_rsp.r.last,
                 s_rsp.r.data,
                 exp_r.id,
                 exp_r.resp,
                 exp_r.last,
                 exp_data
                 ));
          end
          r_count++;
        end
        m_req.r_ready <= rready_hold || chance(rready_pct);
      end
    end
  end

  // response channel rules seen from the master
  cmg_axi_b_t b_last;
  cmg_axi_r_t r_last;
  logic       b_pending;
  logic       r_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_pending <= 1'b0;
      r_pending <= 1'b0;
      cycle     <= 0;
    end else begin
      cycle <= cycle + 1;
      if (cycle > max_cycles) begin
        fail("watchdog");
      end
      if (b_pending && !clear && !freeze && (!s_rsp.b_valid || s_rsp.b != b_last)) begin
        fail("BVALID or B payload changed before BREADY");
      end
      if (r_pending && !clear && !freeze && (!s_rsp.r_valid || s_rsp.r != r_last)) begin
        fail("RVALID or R payload changed before RREADY");
      end
      if (r_pending && freeze) begin
        r_withdrawn++;
      end
      b_pending <= s_rsp.b_valid && !m_req.b_ready;
      r_pending <= s_rsp.r_valid && !m_req.r_ready;
      b_last    <= s_rsp.b;
      r_last    <= s_rsp.r;
      if (wait_ack && any_valid) begin
        valid_under_ack++;
      end
      if (wait_req && !wait_ack && any_valid) begin
        entry_cancels++;
      end
      if (clear_q && !clear && m_req.aw_valid && m_req.w_valid && m_req.ar_valid) begin
        first_cycle_access++;
      end
    end
  end

  // write beat rate and delay toward the core
  bit          beat_watch;
  logic        w_fire_q;
  int unsigned w_beats;
  int unsigned w_first_cycle;
  int unsigned w_last_cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_fire_q <= 1'b0;
      w_beats  <= 0;
    end else begin
      w_fire_q <= m_req.w_valid && s_rsp.w_ready;
      if (!beat_watch) begin
        w_beats <= 0;
      end else begin
        if (m_req.w_valid && s_rsp.w_ready) begin
          if (w_beats == 0) begin
            w_first_cycle <= cycle;
          end
          w_last_cycle <= cycle;
          w_beats <= w_beats + 1;
        end
        if (w_fire_q && !(reg_wr_valid && reg_wr_ready)) begin
          fail("W beat not offered to the core in the cycle after its handshake");
        end
      end
    end
  end

  // no accepted transfer may be open while the core clock is stopped, except the held read
  function automatic int unsigned queued_read_beats();
    int unsigned beats;
    beats = m_req.ar_valid ? int'(m_req.ar.len) + 1 : 0;
    foreach (ar_queue[i]) begin
      beats += int'(ar_queue[i].ax.len) + 1;
    end
    return beats;
  endfunction

  always @(negedge clk) begin
    if (rst_n && !core_run && !clear && !clear_q) begin
      if (b_expect.size() != aw_queue.size() + int'(m_req.aw_valid)) begin
        fail("core clock stopped with a write awaiting B");
      end
      if (r_expect.size() > 1 + queued_read_beats()) begin
        fail("core clock stopped with a read beat open besides the held read");
      end
    end
  end

  // handshake rules seen from outside the gate control; the held read is owed wake when
  // wait_held falls during gating before its R beat was taken
  bit wait_held_seen;
  bit held_r_taken;
  bit read_owed;
  bit wait_r_fire;

  always @(negedge clk) begin
    if (!rst_n || clear || clear_q) begin
      read_owed = 1'b0;
      held_r_taken = 1'b0;
    end else begin
      wait_r_fire = s_rsp.r_valid && m_req.r_ready && core_run && r_expect.size() != 0
          && r_expect[0].wait_beat;
      if (read_owed && !wake) begin
        fail("wake fell before the R beat of the completed held read");
      end
      if (wait_held && !wait_held_seen) begin
        held_r_taken = 1'b0;
      end
      if (wait_r_fire) begin
        held_r_taken = 1'b1;
        read_owed = 1'b0;
      end
      if (wait_held_seen && !wait_held && !held_r_taken && (wait_req || wait_ack || wake)) begin
        read_owed = 1'b1;
      end
    end
    wait_held_seen = rst_n && wait_held;
  end

  a_wake_held_by_ack :
  assert property (@(posedge clk) disable iff (!rst_n) wake && wait_ack |=> wake)
  else fail("wake fell while wait_ack was high");

  a_wake_on_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear && wait_ack |=> wake)
  else fail("no wake for a tile clear under wait_ack");

  a_wake_on_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq && (wait_req || wait_ack) |=> wake)
  else fail("no wake for an interrupt during gating");

  a_wake_on_valid :
  assert property (@(posedge clk) disable iff (!rst_n) any_valid && wait_ack |=> wake)
  else fail("no wake for a VALID under wait_ack");

  a_req_cancel :
  assert property (@(posedge clk) disable iff (!rst_n)
    wait_req && !wait_ack && any_valid |=> !wait_req)
  else fail("wait_req kept after a VALID before wait_ack");

  a_req_needs_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !wait_req ##1 wait_req |-> $past(
      wait_held && !any_valid && !wake && !wait_ack
  ))
  else fail("wait_req rose without a held read on an idle port");

  a_req_with_wake :
  assert property (@(posedge clk) disable iff (!rst_n) wake |-> !wait_req)
  else fail("wait_req and wake high together");

  // stopped core
  a_no_r_while_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
    !core_run |-> !(s_rsp.r_valid && m_req.r_ready))
  else fail("R beat completed while the core clock was stopped");

  a_no_handshake_while_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
    !core_run |-> !((s_rsp.b_valid && m_req.b_ready) || (m_req.aw_valid && s_rsp.aw_ready)
                    || (m_req.w_valid && s_rsp.w_ready) || (m_req.ar_valid && s_rsp.ar_ready)))
  else fail("AXI handshake while the core clock was stopped");

  a_no_rvalid_under_ack :
  assert property (@(posedge clk) disable iff (!rst_n) wait_ack |-> !s_rsp.r_valid)
  else fail("RVALID high while wait_ack was high");

  // tests
  task automatic setup();
    bready_pct = 100;
    rready_pct = 100;
    rready_hold = 1'b0;
    wr_ready_pct = 100;
    rd_ready_pct = 100;
    rsp_delay_max = 0;
    wait_enable = 1'b1;
    wait_hold_min = 0;
    wait_hold_max = 20;
    wait_word = RegWordW'(pick(0, Words - 1));
    for (int unsigned word = 0; word < Words; word++) begin
      err_word[word]  = 1'b0;
      model_mem[word] = {$urandom, $urandom};
      core_mem[word]  = model_mem[word];
    end
    set_latencies(0, 0, 0, 0);
    beat_watch = 1'b0;
    era = 0;
    clear = 1'b0;
    enable = 1'b1;
    irq = 1'b0;
  endtask

  task automatic random_knobs();
    bready_pct = chance(50) ? 100 : pick(5, 90);
    rready_pct = chance(50) ? 100 : pick(5, 90);
    wr_ready_pct = chance(50) ? 100 : pick(20, 90);
    rd_ready_pct = chance(50) ? 100 : pick(20, 90);
    rsp_delay_max = pick(0, 3);
    random_latencies();
  endtask

  task automatic throttle(input int unsigned depth);
    while (aw_queue.size() + ar_queue.size() > depth) begin
      @(negedge clk);
    end
  endtask

  task automatic test_random(input int unsigned count, input int unsigned err_count,
                             input int unsigned aw_gap_max);
    bit stop_toggle;
    mark_errors(err_count);
    stop_toggle = 1'b0;
    fork
      begin
        while (!stop_toggle) begin
          repeat (pick(20, 200)) @(negedge clk);
          enable = 1'b0;
          repeat (pick(1, 6)) @(negedge clk);
          enable = 1'b1;
        end
      end
    join_none
    for (int unsigned i = 0; i < count; i++) begin
      if (i % 50 == 0) begin
        random_knobs();
      end
      throttle(pick(0, 8));
      if (chance(5)) begin
        wait_read(pick(0, 3));
      end else if (chance(50)) begin
        random_write(aw_gap_max, 2, 4);
      end else begin
        random_read(3, 4);
      end
      if (chance(10)) begin
        repeat (pick(1, 20)) @(negedge clk);
      end
    end
    wait_drained(200000, "random traffic");
    stop_toggle = 1'b1;
    check_memory();
  endtask

  task automatic test_w_first(input int unsigned count);
    bready_pct = 30;
    for (int unsigned i = 0; i < count; i++) begin
      throttle(4);
      if (chance(80)) begin
        random_write(40, 0, 2);
      end else begin
        random_read(2, 2);
      end
    end
    wait_drained(100000, "write data before address");
    check_memory();
  endtask

  task automatic test_clear(input int unsigned rounds);
    mark_errors(6);
    for (int unsigned round = 0; round < rounds; round++) begin
      random_knobs();
      for (int unsigned i = 0; i < pick(5, 30); i++) begin
        if (chance(5)) begin
          wait_read(0);
        end else if (chance(50)) begin
          random_write(3, 2, 3);
        end else begin
          random_read(3, 3);
        end
      end
      repeat (pick(0, 150)) @(negedge clk);
      clear_pulse(pick(1, 4));
      wait_drained(100000, $sformatf("clear round %0d", round));
    end
    if (first_cycle_access == 0) begin
      fail("no access presented in the first cycle after a clear");
    end
    $display("accesses presented in the first cycle after a clear %0d of %0d", first_cycle_access,
             rounds);
    check_memory();
  endtask

  task automatic gate_sweep(input bit hold_rready);
    rready_hold = hold_rready;
    rready_pct  = hold_rready ? 100 : 50;
    for (int unsigned ack = 0; ack < 4; ack++) begin
      for (int unsigned stop = 0; stop < 4; stop++) begin
        for (int unsigned restart = 0; restart < 4; restart++) begin
          for (int unsigned hold = 0; hold < 16; hold++) begin
            set_latencies(ack, stop, restart, pick(0, 3));
            wait_hold_min = hold;
            wait_hold_max = hold;
            wait_read(0);
            wait_drained(500, $sformatf(
                         "gate ack %0d stop %0d restart %0d hold %0d", ack, stop, restart, hold));
          end
        end
      end
    end
  endtask

  task automatic test_throughput();
    int unsigned lengths[4] = '{255, 15, 0, 7};
    int unsigned total;
    for (int unsigned round = 0; round < 8; round++) begin
      beat_watch = 1'b0;
      @(negedge clk);
      beat_watch = 1'b1;
      total = 0;
      foreach (lengths[i]) begin
        send_write(AxiIdW'($urandom), 0, lengths[i], 3, AxiBurstIncr, 0, 0);
        total += lengths[i] + 1;
      end
      if (round % 2 == 1) begin
        send_read(AxiIdW'($urandom), 0, 255, 3, AxiBurstIncr, 0);
      end
      wait_drained(2000, "full rate writes");
      if (w_beats != total || w_last_cycle - w_first_cycle + 1 != total) begin
        fail($sformatf("%0d W beats took %0d cycles", w_beats, w_last_cycle - w_first_cycle + 1));
      end
    end
    beat_watch = 1'b0;
    check_memory();
  endtask

  task automatic test_gate_completion();
    gate_sweep(1'b1);
    gate_sweep(1'b0);
    if (stop_count == 0 || held_done_requested == 0 || held_done_acked == 0
        || held_done_stopped == 0) begin
      fail($sformatf(
           "entry handshake not reached: stops %0d, done requested %0d acked %0d stopped %0d",
           stop_count,
           held_done_requested,
           held_done_acked,
           held_done_stopped
           ));
    end
    $display("stops %0d, completions while requested %0d, acked %0d, stopped %0d", stop_count,
             held_done_requested, held_done_acked, held_done_stopped);
    $display("R beats withdrawn by a late wait_ack %0d", r_withdrawn);
  endtask

  task automatic test_gate_irq();
    rready_hold   = 1'b1;
    wait_hold_min = 400;
    wait_hold_max = 400;
    for (int unsigned ack = 0; ack < 4; ack++) begin
      for (int unsigned restart = 0; restart < 4; restart++) begin
        for (int unsigned offset = 0; offset < 16; offset++) begin
          set_latencies(ack, pick(0, 3), restart, pick(0, 3));
          wait_read(0);
          repeat (offset) @(negedge clk);
          irq = 1'b1;
          while (r_expect.size() != 0) begin
            @(negedge clk);
          end
          repeat (pick(0, 3)) @(negedge clk);
          irq = 1'b0;
          wait_drained(500, $sformatf("irq ack %0d restart %0d offset %0d", ack, restart, offset));
        end
      end
    end
    if (held_irq_stopped == 0) begin
      fail("no interrupt reached a stopped core");
    end
    $display("interrupts while stopped %0d", held_irq_stopped);
  endtask

  task automatic test_gate_valid();
    logic [AxiAddrW-1:0] addr;
    rready_hold   = 1'b1;
    wait_hold_min = 30;
    wait_hold_max = 30;
    for (int unsigned ack = 0; ack < 4; ack++) begin
      for (int unsigned stop = 0; stop < 4; stop++) begin
        for (int unsigned offset = 0; offset < 16; offset++) begin
          for (int unsigned kind = 0; kind < 3; kind++) begin
            set_latencies(ack, stop, pick(0, 3), pick(0, 3));
            wait_read(0);
            repeat (offset) @(negedge clk);
            addr = plain_addr();
            unique case (kind)
              0: send_read(AxiIdW'($urandom), addr, 0, 3, AxiBurstIncr, 0);
              1: send_write(AxiIdW'($urandom), addr, pick(0, 3), 3, AxiBurstIncr, 0, 0);
              default: send_write(AxiIdW'($urandom), addr, 0, 3, AxiBurstIncr, 6, 0);
            endcase
            wait_drained(500, $sformatf(
                         "valid ack %0d stop %0d offset %0d kind %0d", ack, stop, offset, kind));
          end
        end
      end
    end
    if (valid_under_ack == 0 || entry_cancels == 0) begin
      fail($sformatf(
           "VALID under wait_ack %0d, entries cancelled %0d", valid_under_ack, entry_cancels));
    end
    $display("cycles with VALID under wait_ack %0d, entries cancelled by VALID %0d",
             valid_under_ack, entry_cancels);
    check_memory();
  endtask

  task automatic test_gate_clear();
    rready_hold   = 1'b1;
    wait_hold_min = 400;
    wait_hold_max = 400;
    for (int unsigned ack = 0; ack < 4; ack++) begin
      for (int unsigned restart = 0; restart < 4; restart++) begin
        for (int unsigned offset = 0; offset < 16; offset++) begin
          set_latencies(ack, pick(0, 3), restart, pick(0, 3));
          wait_read(0);
          repeat (offset) @(negedge clk);
          clear_pulse(pick(1, 3));
          wait_drained(500, $sformatf("clear ack %0d restart %0d offset %0d", ack, restart, offset
                       ));
        end
      end
    end
    if (clear_under_ack == 0) begin
      fail("no clear under wait_ack");
    end
    $display("clears under wait_ack %0d", clear_under_ack);
    check_memory();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 3_000_000;
    end
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);
    setup();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    unique case (test_name)
      "random": test_random(5000, 4, 6);
      "w_first": test_w_first(2000);
      "throughput": test_throughput();
      "errors": test_random(3000, 64, 6);
      "clear": test_clear(200);
      "gate_completion": test_gate_completion();
      "gate_irq": test_gate_irq();
      "gate_valid": test_gate_valid();
      "gate_clear": test_gate_clear();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("B responses %0d, R beats %0d, cycles %0d", b_count, r_count, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule

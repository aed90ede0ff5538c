module tb_chi_bfm_sub (
    input  logic         clk_i,
    input  logic         chi_rst_ni,
    output logic         txsactive_o,
    input  logic         rxsactive_i,
    output logic         txlinkactivereq_o,
    input  logic         txlinkactiveack_i,
    input  logic         rxlinkactivereq_i,
    output logic         rxlinkactiveack_o,
    input  logic         rxreqflitpend_i,
    input  logic         rxreqflitv_i,
    input  logic [147:0] rxreqflit_i,
    output logic         rxreqlcrdv_o,
    input  logic         rxdatflitpend_i,
    input  logic         rxdatflitv_i,
    input  logic [387:0] rxdatflit_i,
    output logic         rxdatlcrdv_o,
    output logic         txrspflitpend_o,
    output logic         txrspflitv_o,
    output logic [ 72:0] txrspflit_o,
    input  logic         txrsplcrdv_i,
    output logic         txdatflitpend_o,
    output logic         txdatflitv_o,
    output logic [387:0] txdatflit_o,
    input  logic         txdatlcrdv_i
);

  localparam int unsigned Entries = 8;
  localparam int unsigned LineBytes = 64;

  // flit layouts, most significant field first
  typedef struct packed {
    logic        trace_tag;
    logic [1:0]  tag_op;
    logic        exp_comp_ack;
    logic        excl;
    logic [7:0]  group_id;
    logic        do_dwt;
    logic [3:0]  mem_attr;
    logic [3:0]  pcrd_type;
    logic [1:0]  order;
    logic        allow_retry;
    logic        likely_shared;
    logic        nse;
    logic        ns;
    logic [47:0] addr;
    logic [2:0]  size;
    logic [6:0]  opcode;
    logic [11:0] return_txn_id;
    logic        endian;
    logic [10:0] return_nid;
    logic [11:0] txn_id;
    logic [10:0] src_id;
    logic [10:0] tgt_id;
    logic [3:0]  qos;
  } req_flit_t;

  typedef struct packed {
    logic        trace_tag;
    logic [1:0]  tag_op;
    logic [3:0]  pcrd_type;
    logic [11:0] dbid;
    logic [2:0]  cbusy;
    logic [2:0]  fwd_state;
    logic [2:0]  resp;
    logic [1:0]  resp_err;
    logic [4:0]  opcode;
    logic [11:0] txn_id;
    logic [10:0] src_id;
    logic [10:0] tgt_id;
    logic [3:0]  qos;
  } rsp_flit_t;

  typedef struct packed {
    logic [3:0]   poison;
    logic [255:0] data;
    logic [31:0]  be;
    logic         cah;
    logic         trace_tag;
    logic [1:0]   tu;
    logic [7:0]   tag;
    logic [1:0]   tag_op;
    logic [1:0]   data_id;
    logic [1:0]   ccid;
    logic [11:0]  dbid;
    logic [2:0]   cbusy;
    logic [4:0]   data_source;
    logic [2:0]   resp;
    logic [1:0]   resp_err;
    logic [3:0]   opcode;
    logic [10:0]  home_nid;
    logic [11:0]  txn_id;
    logic [10:0]  src_id;
    logic [10:0]  tgt_id;
    logic [3:0]   qos;
  } dat_flit_t;

  typedef struct packed {
    logic              busy;
    logic              executed;
    req_flit_t         req;
    logic [1:0]        data_needed;
    logic [1:0]        data_got;
    logic [1:0][255:0] data;
    logic [1:0][31:0]  be;
    logic [1:0][3:0]   poison;
    logic [7:0]        flits_owed;
  } entry_t;

  typedef struct packed {
    logic [3:0] entry;
    rsp_flit_t  flit;
  } rsp_item_t;

  typedef struct packed {
    logic [3:0] entry;
    dat_flit_t  flit;
  } dat_item_t;

  // knobs
  logic [10:0] node_id = 11'h020;
  int unsigned req_entries = Entries;
  int unsigned dat_buffers = 8;
  int unsigned exec_delay_max = 2;
  int unsigned send_gap_max = 0;
  int unsigned handshake_delay_max = 0;
  int unsigned idle_deact = 0;
  bit activate_now = 1'b0;
  bit fault_double_dbid = 1'b0;
  bit fault_comp_for_load = 1'b0;
  bit fault_comp_before_data = 1'b0;
  bit fault_no_credit = 1'b0;
  bit fault_no_pend = 1'b0;
  bit fault_credit_in_stop = 1'b0;
  bit fault_link_txn_id = 1'b0;
  bit fault_ack_before_req = 1'b0;
  bit fault_wrong_txn_id = 1'b0;
  bit fault_recover = 1'b0;
  bit fault_extra_credit = 1'b0;
  bit fault_early_ack_drop = 1'b0;
  bit fault_link_in_run = 1'b0;
  bit fault_sactive_low = 1'b0;
  bit fault_dwt_target = 1'b0;
  bit fault_data_id = 1'b0;
  bit fault_receipt = 1'b0;
  bit fault_no_follow = 1'b0;
  bit fault_dbid_reuse = 1'b0;
  int unsigned fault_grace = 0;

  // results
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  longint unsigned rsp_sent_cycles[$];
  longint unsigned rsp_credit_cycles[$];
  longint unsigned dat_sent_cycles[$];
  longint unsigned dat_credit_cycles[$];
  int unsigned requests_taken = 0;
  int unsigned tx_deactivations = 0;

  logic [7:0] memory[LineBytes];
  entry_t entries[Entries];
  int unsigned arrival[$];
  rsp_item_t rsp_queue[$];
  dat_item_t dat_queue[$];

  logic tx_req_q = 1'b0;
  logic req_pend_prev = 1'b0;
  logic dat_pend_prev = 1'b0;
  logic rx_ack_q = 1'b0;
  int unsigned tx_credit[2] = '{0, 0};
  int unsigned rx_credit[2] = '{0, 0};
  logic [1:0] tx_pend_q = '0;
  int unsigned exec_wait = 0;
  int unsigned idle_count = 0;
  int unsigned gap = 0;
  int delay_count[4] = '{default: -1};

  initial begin
    foreach (memory[index]) memory[index] = 8'h00;
  end

  function automatic void error(string text);
    errors++;
    $display("ERROR %m cycle %0d: %s", cycle, text);
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return high > low ? $urandom_range(high, low) : low;
  endfunction

  function automatic bit delay_done(int unsigned kind, bit condition);
    if (!condition) begin
      delay_count[kind] = -1;
      return 1'b0;
    end
    if (delay_count[kind] < 0) delay_count[kind] = int'(pick(0, handshake_delay_max));
    if (delay_count[kind] == 0) return 1'b1;
    delay_count[kind]--;
    return 1'b0;
  endfunction

  function automatic int unsigned busy_entries();
    int unsigned count = 0;
    foreach (entries[index]) count += entries[index].busy;
    return count;
  endfunction

  function automatic bit owed();
    return busy_entries() != 0 || rsp_queue.size() != 0 || dat_queue.size() != 0;
  endfunction

  // memory access of one aligned value, big-endian with the most significant byte first
  function automatic logic [63:0] read_value(int unsigned base, int unsigned bytes, logic endian);
    logic [63:0] value = '0;
    for (int unsigned index = 0; index < bytes; index++) begin
      value[8*index+:8] = memory[(base+(endian?bytes-1-index : index))%LineBytes];
    end
    return value;
  endfunction

  function automatic void write_value(int unsigned base, int unsigned bytes, logic endian,
                                      logic [63:0] value);
    for (int unsigned index = 0; index < bytes; index++) begin
      memory[(base+(endian?bytes-1-index : index))%LineBytes] = value[8*index+:8];
    end
  endfunction

  function automatic logic [63:0] flit_value(logic [255:0] data, int unsigned base,
                                             int unsigned bytes, logic endian);
    logic [63:0] value = '0;
    for (int unsigned index = 0; index < bytes; index++) begin
      value[8*index+:8] = data[8*((base+(endian?bytes-1-index : index))%32)+:8];
    end
    return value;
  endfunction

  function automatic logic [255:0] value_lanes(int unsigned base, int unsigned bytes, logic endian,
                                               logic [63:0] value);
    logic [255:0] data = '0;
    for (int unsigned index = 0; index < bytes; index++) begin
      data[8*((base+(endian?bytes-1-index : index))%32)+:8] = value[8*index+:8];
    end
    return data;
  endfunction

  function automatic logic [63:0] alu(logic [2:0] operation, logic [63:0] old, logic [63:0] operand,
                                      int unsigned bytes);
    logic [63:0] mask = bytes == 8 ? '1 : (64'd1 << (8 * bytes)) - 1;
    logic signed [63:0] old_signed = $signed(old << (64 - 8 * bytes)) >>> (64 - 8 * bytes);
    logic signed [63:0] operand_signed = $signed(operand << (64 - 8 * bytes)) >>> (64 - 8 * bytes);
    case (operation)
      3'd0: return (old + operand) & mask;
      3'd1: return old & ~operand & mask;
      3'd2: return (old ^ operand) & mask;
      3'd3: return (old | operand) & mask;
      3'd4: return old_signed > operand_signed ? old : operand;
      3'd5: return old_signed < operand_signed ? old : operand;
      3'd6: return old > operand ? old : operand;
      default: return old < operand ? old : operand;
    endcase
  endfunction

  function automatic rsp_flit_t response(req_flit_t req, logic [4:0] opcode, logic [1:0] resp_err,
                                         bit to_return, logic [11:0] dbid);
    rsp_flit_t flit = '0;
    flit.qos = req.qos;
    flit.tgt_id = to_return ? req.return_nid : req.src_id;
    flit.txn_id = to_return ? req.return_txn_id : req.txn_id;
    flit.src_id = node_id;
    flit.opcode = opcode;
    flit.resp_err = resp_err;
    flit.dbid = dbid;
    flit.trace_tag = req.trace_tag;
    return flit;
  endfunction

  function automatic rsp_flit_t persist(req_flit_t req);
    rsp_flit_t flit = response(req, 5'h0c, 2'b00, 1'b1, {4'b0, req.group_id});
    flit.txn_id = '0;
    return flit;
  endfunction

  function automatic dat_flit_t comp_data(req_flit_t req, logic [1:0] data_id, logic [255:0] data,
                                          logic [1:0] resp_err);
    dat_flit_t flit = '0;
    flit.qos = req.qos;
    flit.tgt_id = req.return_nid;
    flit.txn_id = req.return_txn_id;
    flit.src_id = node_id;
    flit.home_nid = req.src_id;
    flit.opcode = req.opcode == 7'h11 ? 4'hb : 4'h4;
    flit.resp_err = resp_err;
    flit.dbid = req.txn_id;
    flit.ccid = req.addr[5:4];
    flit.data_id = data_id ^ (fault_data_id ? 2'b10 : 2'b00);
    fault_data_id = 1'b0;
    flit.trace_tag = req.trace_tag;
    flit.be = '1;
    flit.data = data;
    return flit;
  endfunction

  function automatic void queue_rsp(int unsigned entry, rsp_flit_t flit);
    rsp_queue.push_back('{entry: 4'(entry), flit: flit});
    entries[entry].flits_owed++;
  endfunction

  function automatic void queue_dat(int unsigned entry, dat_flit_t flit);
    dat_queue.push_back('{entry: 4'(entry), flit: flit});
    entries[entry].flits_owed++;
  endfunction

  function automatic bit is_combined(logic [6:0] opcode);
    return opcode inside {7'h50, 7'h51, 7'h52, 7'h60, 7'h61, 7'h62, 7'h70, 7'h71};
  endfunction

  function automatic bit is_write(logic [6:0] opcode);
    return opcode == 7'h1c || opcode == 7'h1d || opcode == 7'h4e || is_combined(opcode);
  endfunction

  function automatic bit is_partial(logic [6:0] opcode);
    return opcode inside {7'h1c, 7'h60, 7'h61, 7'h62, 7'h70};
  endfunction

  function automatic bit is_atomic(logic [6:0] opcode);
    return opcode >= 7'h28 && opcode <= 7'h39;
  endfunction

  function automatic void take_request(req_flit_t req);
    int unsigned entry = Entries;
    foreach (entries[index]) begin
      if (!entries[index].busy && entry == Entries) entry = index;
    end
    if (entry == Entries) begin
      error("request flit with no free entry");
      return;
    end
    requests_taken++;
    entries[entry] = '0;
    entries[entry].busy = 1'b1;
    entries[entry].req = req;
    if (is_write(req.opcode))
      entries[entry].data_needed = req.size == 3'd6 || !is_partial(req.opcode) ? 2 : 1;
    else if (is_atomic(req.opcode)) entries[entry].data_needed = 1;
    arrival.push_back(entry);
    if (entries[entry].data_needed != 0 || req.opcode == 7'h44) begin
      int unsigned dbid = entry;
      if (fault_dbid_reuse) begin
        foreach (entries[index]) begin
          if (index != entry && entries[index].busy &&
              entries[index].data_got < entries[index].data_needed) begin
            dbid = index;
          end
        end
        fault_dbid_reuse = 1'b0;
      end
      queue_rsp(entry, response(req, 5'h06, 2'b00, req.do_dwt && !fault_dwt_target, 12'(dbid)));
      if (req.do_dwt) fault_dwt_target = 1'b0;
      if (fault_double_dbid) begin
        fault_double_dbid = 1'b0;
        queue_rsp(entry, response(req, 5'h06, 2'b00, req.do_dwt, 12'(entry)));
      end
      if (fault_comp_before_data && req.opcode[6:3] == 4'b0101) begin
        fault_comp_before_data = 1'b0;
        queue_rsp(entry, response(req, 5'h04, 2'b00, 1'b0, 12'(entry)));
      end
    end
    if ((req.opcode == 7'h04 || req.opcode == 7'h11) && (req.order != 2'b00 || fault_receipt)) begin
      fault_receipt = 1'b0;
      queue_rsp(entry, response(req, 5'h08, 2'b00, 1'b0, 12'(entry)));
    end
  endfunction

  function automatic void take_data(dat_flit_t flit);
    int unsigned entry = flit.txn_id;
    int unsigned index = flit.data_id[1];
    if (entry >= Entries || !entries[entry].busy || entries[entry].data_got >= entries[entry].data_needed) begin
      error($sformatf("write data for TxnID 0x%0h matches no entry waiting for data", flit.txn_id));
      return;
    end
    if (entries[entry].data_needed == 1) index = 0;
    entries[entry].data[index] = flit.data;
    entries[entry].be[index] = flit.be;
    entries[entry].poison[index] = flit.poison;
    entries[entry].data_got++;
  endfunction

  // runs the oldest request once its data is present
  function automatic void execute(int unsigned entry);
    req_flit_t req = entries[entry].req;
    int unsigned bytes = 1 << req.size;
    logic [1:0] data_id = {req.addr[5], 1'b0};
    bit poisoned = 1'b0;
    entries[entry].executed = 1'b1;
    for (int unsigned index = 0; index < 2; index++) begin
      if (entries[entry].poison[index] != '0) poisoned = 1'b1;
    end
    if (req.opcode == 7'h04 || req.opcode == 7'h11) begin
      if (req.size == 3'd6) begin
        for (int unsigned half = 0; half < 2; half++) begin
          logic [255:0] data;
          for (int unsigned lane = 0; lane < 32; lane++) data[8*lane+:8] = memory[32*half+lane];
          queue_dat(entry, comp_data(req, 2'(2 * half), data, 2'b00));
        end
      end else begin
        logic [255:0] data;
        for (int unsigned lane = 0; lane < 32; lane++)
        data[8*lane+:8] = memory[32*req.addr[5]+lane];
        queue_dat(entry, comp_data(req, data_id, data, 2'b00));
      end
    end else if (is_write(req.opcode)) begin
      for (int unsigned index = 0; index < entries[entry].data_needed && !poisoned; index++) begin
        int unsigned half = entries[entry].data_needed == 2 ? index : req.addr[5];
        for (int unsigned lane = 0; lane < 32; lane++) begin
          if (entries[entry].be[index][lane])
            memory[32*half+lane] = entries[entry].data[index][8*lane+:8];
        end
      end
      queue_rsp(entry, response(req, 5'h04, poisoned ? 2'b11 : 2'b00, 1'b0, 12'(entry)));
      if (is_combined(req.opcode)) queue_rsp(entry, response(req, 5'h14, 2'b00, 1'b0, 12'(entry)));
      if (req.opcode == 7'h52 || req.opcode == 7'h62) queue_rsp(entry, persist(req));
    end else if (req.opcode == 7'h44) begin
      foreach (memory[index]) memory[index] = 8'h00;
      queue_rsp(entry, response(req, 5'h04, 2'b00, 1'b0, 12'(entry)));
    end else if (req.opcode == 7'h13) begin
      queue_rsp(entry, response(req, 5'h04, 2'b00, 1'b0, 12'(entry)));
      queue_rsp(entry, persist(req));
    end else if (req.opcode == 7'h05 || req.opcode == 7'h3a) begin
      entries[entry].executed = 1'b1;
    end else if (is_atomic(req.opcode)) begin
      logic [255:0] operand_data = entries[entry].data[0];
      bit compare = req.opcode == 7'h39;
      bit store = req.opcode[6:3] == 4'b0101;
      int unsigned width = compare ? bytes / 2 : bytes;
      int unsigned target = req.addr[5:0] & ~(width - 1);
      bit supported = compare ? bytes inside {2, 4, 8, 16} : bytes inside {1, 2, 4, 8};
      logic [63:0] old = read_value(target, width, req.endian);
      logic [63:0] operand = flit_value(operand_data, target, width, req.endian);
      if (supported && !poisoned) begin
        if (compare) begin
          if (old == operand)
            write_value(target, width, req.endian, flit_value(
                        operand_data, target ^ width, width, req.endian));
        end else if (req.opcode == 7'h38) begin
          write_value(target, width, req.endian, operand);
        end else begin
          write_value(target, width, req.endian, alu(req.opcode[2:0], old, operand, width));
        end
      end
      if (store) begin
        queue_rsp(entry, response(
                  req, 5'h04, supported && !poisoned ? 2'b00 : 2'b11, 1'b0, 12'(entry)));
      end else if (fault_comp_for_load) begin
        fault_comp_for_load = 1'b0;
        queue_rsp(entry, response(req, 5'h04, 2'b00, 1'b0, 12'(entry)));
      end else begin
        queue_dat(entry, comp_data(
                  req,
                  data_id,
                  value_lanes(
                      target, width, req.endian, old
                  ),
                  supported && !poisoned ? 2'b00 : 2'b11
                  ));
      end
    end else begin
      queue_rsp(entry, response(req, 5'h04, 2'b00, 1'b0, 12'(entry)));
    end
  endfunction

  always @(posedge clk_i or negedge chi_rst_ni) begin
    if (!chi_rst_ni) begin
      txsactive_o <= 1'b0;
      txlinkactivereq_o <= 1'b0;
      rxlinkactiveack_o <= 1'b0;
      rxreqlcrdv_o <= 1'b0;
      rxdatlcrdv_o <= 1'b0;
      txrspflitpend_o <= 1'b0;
      txrspflitv_o <= 1'b0;
      txrspflit_o <= '0;
      txdatflitpend_o <= 1'b0;
      txdatflitv_o <= 1'b0;
      txdatflit_o <= '0;
      tx_req_q = 1'b0;
      rx_ack_q = 1'b0;
      req_pend_prev = 1'b0;
      dat_pend_prev = 1'b0;
      tx_credit = '{0, 0};
      rx_credit = '{0, 0};
      tx_pend_q = '0;
      exec_wait = 0;
      idle_count = 0;
      gap = 0;
      delay_count = '{default: -1};
      foreach (entries[index]) entries[index] = '0;
      arrival.delete();
      rsp_queue.delete();
      dat_queue.delete();
    end else begin
      logic tx_ack;
      logic rx_req;
      logic tx_req_next;
      logic rx_ack_next;
      logic rx_ack_kept;
      logic [1:0] lcrdv_next;
      logic rsp_valid_next;
      logic dat_valid_next;
      rsp_flit_t rsp_next;
      dat_flit_t dat_next;
      bit tx_run;
      bit rx_act;
      bit rx_run;
      bit rx_deact;
      bit want_up;
      bit want_down;

      cycle++;
      if (fault_grace != 0) fault_grace--;
      tx_ack = txlinkactiveack_i;
      rx_req = rxlinkactivereq_i;

      // credits from the partner
      if (txrsplcrdv_i) begin
        tx_credit[0]++;
        rsp_credit_cycles.push_back(cycle);
      end
      if (txdatlcrdv_i) begin
        tx_credit[1]++;
        dat_credit_cycles.push_back(cycle);
      end
      if (!tx_ack) tx_credit = '{0, 0};

      // flits from the partner
      if (rxreqflitv_i && !req_pend_prev) error("REQ flit without FLITPEND in the cycle before");
      if (rxdatflitv_i && !dat_pend_prev) error("DAT flit without FLITPEND in the cycle before");
      req_pend_prev = rxreqflitpend_i;
      dat_pend_prev = rxdatflitpend_i;
      if (rxreqflitv_i) begin
        req_flit_t req;
        req = rxreqflit_i;
        if (rx_credit[0] != 0) rx_credit[0]--;
        else if (fault_grace == 0) error("REQ flit without a credit");
        if (req.opcode != 7'h00) take_request(req);
      end
      if (rxdatflitv_i) begin
        dat_flit_t flit;
        flit = rxdatflit_i;
        if (rx_credit[1] != 0) rx_credit[1]--;
        else if (fault_grace == 0) error("DAT flit without a credit");
        if (flit.opcode != 4'h0) take_data(flit);
      end

      // execution in arrival order
      if (arrival.size() != 0) begin
        int unsigned entry;
        entry = arrival[0];
        if (entries[entry].executed) begin
          void'(arrival.pop_front());
        end else if (entries[entry].data_got == entries[entry].data_needed) begin
          if (exec_wait == 0) begin
            execute(entry);
            void'(arrival.pop_front());
            exec_wait = pick(0, exec_delay_max);
          end else begin
            exec_wait--;
          end
        end
      end
      foreach (entries[index]) begin
        if (entries[index].busy && entries[index].executed && entries[index].flits_owed == 0) begin
          bit queued;
          queued = 1'b0;
          foreach (arrival[position]) if (arrival[position] == index) queued = 1'b1;
          if (!queued) entries[index].busy = 1'b0;
        end
      end

      // link states
      tx_run = tx_req_q && tx_ack;
      rx_act = rx_req && !rx_ack_q;
      rx_run = rx_req && rx_ack_q;
      rx_deact = !rx_req && rx_ack_q;
      idle_count = owed() || !tx_run ? 0 : idle_count + 1;

      rx_ack_kept = rx_ack_q;
      if (delay_done(3, rx_deact && rx_credit[0] == 0 && rx_credit[1] == 0 && !tx_req_q)) begin
        rx_ack_kept = 1'b0;
      end
      if (fault_early_ack_drop && rx_deact && !tx_req_q) begin
        // the partner's link flits still on their way carry credits that are gone
        fault_early_ack_drop = 1'b0;
        fault_grace = 4;
        rx_ack_kept = 1'b0;
        rx_credit = '{0, 0};
      end

      tx_req_next = tx_req_q;
      want_up = rx_req || owed() || activate_now;
      want_down = rx_deact && !fault_no_follow ||
          idle_deact != 0 && idle_count >= idle_deact && !owed() && !activate_now;
      if (delay_done(0, !tx_req_q && !tx_ack && want_up) && (!rx_ack_kept || fault_recover)) begin
        tx_req_next   = 1'b1;
        fault_recover = 1'b0;
      end
      if (delay_done(1, tx_run && want_down && !rx_act)) begin
        tx_req_next = 1'b0;
        tx_deactivations++;
        idle_count = 0;
      end

      rx_ack_next = rx_ack_kept;
      if (delay_done(2, rx_act) && tx_req_next) rx_ack_next = 1'b1;
      if (fault_ack_before_req && rx_act && !tx_req_q) begin
        fault_ack_before_req = 1'b0;
        fault_recover = 1'b1;
        tx_req_next = 1'b0;
        rx_ack_next = 1'b1;
      end

      // REQ credits only against free entries
      lcrdv_next = '0;
      if (rx_run && rx_ack_next) begin
        if (rx_credit[0] < 15 && rx_credit[0] + busy_entries() < req_entries ||
            fault_extra_credit) begin
          lcrdv_next[0] = 1'b1;
          rx_credit[0]++;
          if (rx_credit[0] > 15) fault_extra_credit = 1'b0;
        end
        if (rx_credit[1] < dat_buffers && rx_credit[1] < 15) begin
          lcrdv_next[1] = 1'b1;
          rx_credit[1]++;
        end
      end
      if (fault_credit_in_stop && !rx_req && !rx_ack_q) begin
        fault_credit_in_stop = 1'b0;
        lcrdv_next[0] = 1'b1;
      end

      // responses, link flits in DEACTIVATE
      rsp_valid_next = 1'b0;
      dat_valid_next = 1'b0;
      rsp_next = '0;
      dat_next = '0;
      if (gap != 0) gap--;
      if (tx_run && tx_req_next && gap == 0) begin
        if (rsp_queue.size() != 0 && (tx_pend_q[0] || fault_no_pend) &&
            (tx_credit[0] != 0 || fault_no_credit)) begin
          rsp_item_t item;
          item = rsp_queue.pop_front();
          rsp_next = item.flit;
          if (fault_wrong_txn_id) begin
            fault_wrong_txn_id = 1'b0;
            rsp_next.txn_id = rsp_next.txn_id ^ 12'h800;
          end
          rsp_valid_next = 1'b1;
          entries[item.entry].flits_owed--;
          if (tx_credit[0] != 0) tx_credit[0]--;
          fault_no_credit = 1'b0;
          fault_no_pend   = 1'b0;
          rsp_sent_cycles.push_back(cycle + 1);
        end
        if (dat_queue.size() != 0 && tx_pend_q[1] && tx_credit[1] != 0) begin
          dat_item_t item;
          item = dat_queue.pop_front();
          dat_next = item.flit;
          dat_valid_next = 1'b1;
          entries[item.entry].flits_owed--;
          tx_credit[1]--;
          dat_sent_cycles.push_back(cycle + 1);
        end
        if (!rsp_valid_next && fault_link_in_run && tx_pend_q[0] && tx_credit[0] != 0) begin
          fault_link_in_run = 1'b0;
          rsp_valid_next = 1'b1;
          tx_credit[0]--;
        end
        if (rsp_valid_next || dat_valid_next) gap = pick(0, send_gap_max);
      end else if (!tx_req_next && tx_ack) begin
        if (tx_pend_q[0] && tx_credit[0] != 0) begin
          rsp_valid_next = 1'b1;
          tx_credit[0]--;
          if (fault_link_txn_id) begin
            fault_link_txn_id = 1'b0;
            rsp_next.txn_id   = 12'h001;
          end
        end
        if (tx_pend_q[1] && tx_credit[1] != 0) begin
          dat_valid_next = 1'b1;
          tx_credit[1]--;
        end
      end

      txsactive_o <= owed() && !fault_sactive_low;
      txlinkactivereq_o <= tx_req_next;
      rxlinkactiveack_o <= rx_ack_next;
      rxreqlcrdv_o <= lcrdv_next[0];
      rxdatlcrdv_o <= lcrdv_next[1];
      txrspflitv_o <= rsp_valid_next;
      txdatflitv_o <= dat_valid_next;
      txrspflit_o <= rsp_next;
      txdatflit_o <= dat_next;
      tx_pend_q[0] = rsp_queue.size() != 0 || tx_credit[0] != 0 && !tx_req_next || fault_link_in_run;
      tx_pend_q[1] = dat_queue.size() != 0 || tx_credit[1] != 0 && !tx_req_next;
      txrspflitpend_o <= tx_pend_q[0] && !fault_no_pend;
      txdatflitpend_o <= tx_pend_q[1];
      tx_req_q = tx_req_next;
      rx_ack_q = rx_ack_next;
    end
  end

endmodule

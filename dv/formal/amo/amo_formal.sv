module amo_formal
  import cmg_pkg::*;
  import cmg_amo_pkg::*;
#(
    localparam cmg_cfg_t Cfg = CmgCfgReduced
) (
    input logic              clk_i,
    input logic              run_i,
    input logic              req_valid_i,
    input cmg_amo_op_e       req_op_i,
    input logic              req_size64_i,
    input logic              req_half_i,
    input cmg_wake_e         req_wake_i,
    input logic        [7:0] req_operand_i,
    input logic        [7:0] req_compare_i,
    input logic              rsp_ready_i,
    input logic              wait_room_i,
    input logic              ecc_arm_i,
    input logic        [6:0] ecc_bit_i
);

  localparam cmg_node_t Node = '{x: 3'd1, y: 3'd1};

  // reference result of one operation, from the interface tables
  typedef struct packed {
    logic [DataW-1:0] word;
    logic [DataW-1:0] old;
  } serial_t;

  function automatic serial_t serial(cmg_amo_op_e op, logic size64, logic half,
                                     logic [DataW-1:0] word, logic [DataW-1:0] operand,
                                     logic [DataW-1:0] compare);
    serial_t             result;
    logic    [DataW-1:0] old;
    logic    [DataW-1:0] arg;
    logic    [DataW-1:0] cmp;
    logic    [DataW-1:0] value;
    if (size64) begin
      old = word;
      arg = operand;
      cmp = compare;
    end else begin
      old = {32'd0, half ? word[63:32] : word[31:0]};
      arg = {32'd0, operand[31:0]};
      cmp = {32'd0, compare[31:0]};
    end
    unique case (op)
      AmoSwap: value = arg;
      AmoAdd: value = old + arg;
      AmoAnd: value = old & arg;
      AmoOr: value = old | arg;
      AmoXor: value = old ^ arg;
      AmoSmin:
      value = size64 ? ($signed(old) < $signed(arg) ? old : arg) :
          ($signed(old[31:0]) < $signed(arg[31:0]) ? old : arg);
      AmoSmax:
      value = size64 ? ($signed(old) > $signed(arg) ? old : arg) :
          ($signed(old[31:0]) > $signed(arg[31:0]) ? old : arg);
      AmoUmin: value = old < arg ? old : arg;
      AmoUmax: value = old > arg ? old : arg;
      AmoCas: value = old == cmp ? arg : old;
      default: value = old;
    endcase
    result.old = old;
    if (size64) begin
      result.word = value;
    end else if (half) begin
      result.word = {value[31:0], word[31:0]};
    end else begin
      result.word = {word[63:32], value[31:0]};
    end
    return result;
  endfunction

  // AMOs on sync word 0 of slice 0, the only word the memory stand-in keeps,
  // with operands sign-extended from 8 bits so that every width wraps and
  // every signed compare flips
  cmg_amo_in_t      req;
  cmg_csr_cfg_t     csr_cfg;
  logic             req_ready;
  logic             rsp_valid;
  cmg_rsp_flit_t    rsp;
  logic             purge_done;
  cmg_slice_event_t slice_event;
  logic             ecc_used;
  logic             init_done;
  logic             wait_op_valid;
  cmg_wait_op_t     wait_op;
  logic             err_valid;
  cmg_err_rec_t     err;

  always_comb begin
    req              = '0;
    req.source       = SourceMesh;
    req.mtype        = MsgAmo;
    req.sync_addr    = SyncAddrW'({req_half_i, 2'b00});
    req.op           = req_op_i;
    req.size64       = req_size64_i;
    req.wake         = req_wake_i;
    req.operand      = DataW'($signed(req_operand_i));
    req.compare      = DataW'($signed(req_compare_i));

    // single-bit errors only, in any of the 72 stored bits
    csr_cfg          = '0;
    csr_cfg.ecc_arm  = ecc_arm_i;
    csr_cfg.ecc_mask = 72'(1) << ecc_bit_i;
  end

  cmg_amo_unit #(
      .Cfg(Cfg)
  ) u_amo (
      .clk_i          (clk_i),
      .rst_ni         (1'b1),
      .run_i          (run_i),
      .slice_id_i     ('0),
      .node_i         (Node),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (req_ready),
      .req_i          (req),
      .rsp_valid_o    (rsp_valid),
      .rsp_ready_i    (rsp_ready_i),
      .rsp_o          (rsp),
      .chi_ans_valid_o(),
      .chi_ans_o      (),
      .purge_done_o   (purge_done),
      .event_o        (slice_event),
      .csr_cfg_i      (csr_cfg),
      .ecc_used_o     (ecc_used),
      .init_done_o    (init_done),
      .wait_op_valid_o(wait_op_valid),
      .wait_op_o      (wait_op),
      .wait_room_i    (wait_room_i),
      .err_valid_o    (err_valid),
      .err_o          (err)
  );

  // start where the zeroing sweep ends, with the word and its check bits zero
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (req_op_i <= AmoCas);
    assume (req_wake_i != 2'd3);
    assume (ecc_bit_i < 7'd72);
    assume (!req_size64_i || !req_half_i);
    if (first_q) begin
      assume (!u_amo.sweep_active_q);
      assume (!u_amo.hold_valid_q);
      assume (!u_amo.s1_valid_q);
      assume (!u_amo.s2_valid_q);
      assume (!u_amo.s3_valid_q);
      assume (!u_amo.s4_valid_q);
      assume (!u_amo.written_valid_q);
      assume (u_amo.s1_select_q == '0);
      assume (!u_amo.inject_used_q);
      assume (u_amo.u_rsp_queue.count_q == '0);
      assume (u_amo.u_rsp_queue.read_ptr_q == u_amo.u_rsp_queue.write_ptr_q);
    end
  end

  // serial order: the shadow word as the operations before this one left it,
  // and its copies carried down the encode and write stages to the memory.
  // run_i may fall at any edge, and the serial order then starts again from
  // the zero word that the next sweep leaves.
  logic    [DataW-1:0] shadow_q;
  logic    [DataW-1:0] encode_shadow_q;
  logic    [DataW-1:0] write_shadow_q;
  logic    [DataW-1:0] memory_shadow_q;
  serial_t             expect_result;

  assign expect_result = serial(
      u_amo.s2_q.op,
      u_amo.s2_q.size64,
      u_amo.s2_q.sync_addr[2],
      shadow_q,
      u_amo.s2_q.operand,
      u_amo.s2_q.compare
  );

  always_ff @(posedge clk_i) begin
    if (first_q || !run_i) begin
      shadow_q        <= '0;
      memory_shadow_q <= '0;
    end else begin
      if (u_amo.s2_amo) begin
        shadow_q        <= expect_result.word;
        encode_shadow_q <= expect_result.word;
      end
      if (u_amo.s3_valid_q) begin
        write_shadow_q <= encode_shadow_q;
      end
      if (u_amo.s4_valid_q) begin
        memory_shadow_q <= write_shadow_q;
      end
    end
  end

  // stored word 0 and the word the write stage holds, as a read would see them
  logic [DataW-1:0] memory_data;
  logic             memory_corrected;
  logic             memory_fatal;
  logic [DataW-1:0] write_data;
  logic             write_corrected;
  logic             write_fatal;

  cmg_secded_dec u_memory_dec (
      .data_i     (u_amo.u_data.row0_q),
      .check_i    (u_amo.u_check.row0_q[SecdedCheckW-1:0]),
      .data_o     (memory_data),
      .corrected_o(memory_corrected),
      .fatal_o    (memory_fatal)
  );

  cmg_secded_dec u_write_dec (
      .data_i     (u_amo.s4_q.stored_data),
      .check_i    (u_amo.s4_q.stored_check),
      .data_o     (write_data),
      .corrected_o(write_corrected),
      .fatal_o    (write_fatal)
  );

  always_comb begin
    if (!first_q) begin
      // every AMO answers OK with the old value of the serial order
      if (u_amo.s2_amo) begin
        assert (u_amo.rsp_push);
        assert (u_amo.rsp_payload.status == StOk);
        assert (u_amo.rsp_payload.data == expect_result.old);
      end

      // every bypass source and the memory hold the word of the serial order,
      // with no double error
      assert (!u_amo.s2_valid_q || u_amo.s2_amo);
      if (u_amo.s2_amo) begin
        assert (u_amo.s2_old_q == shadow_q);
        assert (!u_amo.s2_fatal_q);
      end
      if (u_amo.s1_valid_q) begin
        assert (!u_amo.s2_valid_q);
        assert (u_amo.s1_source.data == shadow_q);
        assert (!u_amo.s1_source.fatal);
      end
      if (u_amo.s3_valid_q) begin
        assert (u_amo.s3_q.data == encode_shadow_q);
        assert (u_amo.s3_seen.state.data == encode_shadow_q);
        assert (!u_amo.s3_seen.state.fatal);
        assert (!u_amo.s3_q.fatal);
      end
      if (u_amo.s4_valid_q) begin
        assert (u_amo.s4_q.seen.state.data == write_shadow_q);
        assert (!u_amo.s4_q.seen.state.fatal);
        assert (!u_amo.s4_q.write || (write_data == write_shadow_q && !write_fatal));
      end
      if (u_amo.written_valid_q) begin
        assert (u_amo.written_q.state.data == memory_shadow_q);
        assert (!u_amo.written_q.state.fatal);
      end
      // row 0 keeps its old word until the end of the first sweep cycle
      if (!u_amo.sweep_active_q || u_amo.sweep_row_q != '0) begin
        assert (memory_data == memory_shadow_q && !memory_fatal);
      end
      assert (!(u_amo.s2_valid_q && u_amo.s3_valid_q));
      assert (!(u_amo.s3_valid_q && u_amo.s4_valid_q));
      if (u_amo.s3_valid_q) begin
        assert (shadow_q == encode_shadow_q);
      end else if (u_amo.s4_valid_q) begin
        assert (shadow_q == write_shadow_q);
      end else begin
        assert (shadow_q == memory_shadow_q);
      end
      if (u_amo.sweep_active_q) begin
        assert (!u_amo.hold_valid_q && !u_amo.s1_valid_q && !u_amo.s2_valid_q);
        assert (!u_amo.s3_valid_q && !u_amo.s4_valid_q && !u_amo.written_valid_q);
        assert (shadow_q == '0 && memory_shadow_q == '0);
      end
    end
  end

  // induction invariants: only legal AMOs on word 0 in flight, spaced two
  // cycles apart, with the bypass selects that spacing gives
  function automatic logic legal(logic [1:0] kind, logic [SyncAddrW-1:0] sync_addr);
    return kind == 2'd0 && sync_addr[SyncAddrW-1:3] == '0;
  endfunction

  always_comb begin
    if (!first_q) begin
      if (u_amo.hold_valid_q) begin
        assert (legal(2'(u_amo.hold_q.kind), u_amo.hold_q.sync_addr));
        assert (!u_amo.s1_valid_q && u_amo.s2_valid_q);
      end
      if (u_amo.s1_valid_q) begin
        assert (legal(2'(u_amo.s1_q.kind), u_amo.s1_q.sync_addr));
        assert (u_amo.s1_lane_q == '0);
        assert (u_amo.s1_select_q == {
          u_amo.written_valid_q && !u_amo.s4_valid_q && !u_amo.s3_valid_q,
          u_amo.s4_valid_q && !u_amo.s3_valid_q,
          u_amo.s3_valid_q
        });
      end else begin
        assert (u_amo.s1_select_q == '0);
      end
      if (u_amo.s2_valid_q) begin
        assert (legal(2'(u_amo.s2_q.kind), u_amo.s2_q.sync_addr));
      end
      assert (!u_amo.s3_valid_q || u_amo.s3_q.word == '0);
      assert (!u_amo.s4_valid_q || u_amo.s4_q.seen.word == '0);
      assert (!u_amo.written_valid_q || u_amo.written_q.word == '0);
      assert (!u_amo.s3_valid_q || !u_amo.s3_q.inject || u_amo.s3_q.write);
      assert (!u_amo.s3_valid_q || u_amo.s3_q.write || encode_shadow_q == memory_shadow_q);
      assert (!u_amo.s4_valid_q || u_amo.s4_q.write || write_shadow_q == memory_shadow_q);
      assert (u_amo.inject_mask_q != '0 && (u_amo.inject_mask_q & (u_amo.inject_mask_q - 1'b1)) == '0);
      assert (u_amo.inject_seen_q == '0);
      assert (u_amo.inject_corrected_q && !u_amo.inject_fatal_q);
    end
  end

  // reach: three AMOs on the word back to back through the encode-stage
  // bypass, a corrected error taken through a bypass, and a memory read that
  // corrects an injected write
  logic [1:0] encode_bypasses_q;
  logic       s2_bypass_q;

  always_ff @(posedge clk_i) begin
    if (first_q || !run_i) begin
      encode_bypasses_q <= '0;
      s2_bypass_q       <= 1'b0;
    end else begin
      if (u_amo.s1_valid_q) begin
        s2_bypass_q <= u_amo.s1_select_q != '0;
        if (!u_amo.s1_select_q[0]) begin
          encode_bypasses_q <= '0;
        end else if (encode_bypasses_q != 2'd3) begin
          encode_bypasses_q <= encode_bypasses_q + 2'd1;
        end
      end
    end
  end

  always_comb begin
    if (!first_q) begin
      cover (u_amo.s2_amo && encode_bypasses_q == 2'd2);
      cover (u_amo.s2_amo && u_amo.s2_corrected_q && s2_bypass_q);
      cover (u_amo.s2_amo && u_amo.s2_corrected_q && !s2_bypass_q);
    end
  end

endmodule

  // clock, reset and test arguments
  logic   clk;
  logic   rst_n;
  longint cycle;
  longint watchdog_limit;
  string  test_name;
  int     seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic pulse_reset(int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic void read_test_args(string default_test);
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = default_test;
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
  endfunction

  function automatic void fail(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, "TEST FAILED: %s", reason);
  endfunction

  // independent tile placement: x = t mod mesh_x, y = t / mesh_x
  function automatic cmg_node_t node_of(int tile);
    cmg_node_t node;
    node.x = CoordW'(tile % Cfg.mesh_x);
    node.y = CoordW'(tile / Cfg.mesh_x);
    return node;
  endfunction

  function automatic int tile_of(cmg_node_t node);
    return int'(node.y) * Cfg.mesh_x + int'(node.x);
  endfunction

  // request flit from a tile to the unit under test
  function automatic cmg_req_flit_t request_flit(cmg_msg_e mtype, int tile, int tag,
                                                 logic [ReqPayloadW-1:0] payload);
    cmg_req_flit_t flit;
    flit = '0;
    flit.hdr.mtype = mtype;
    flit.hdr.dst = SliceNode;
    flit.hdr.src = TileIdW'(tile);
    flit.hdr.tag = TagW'(tag);
    flit.payload = payload;
    return flit;
  endfunction

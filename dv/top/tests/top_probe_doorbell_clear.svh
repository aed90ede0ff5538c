  // A doorbell and a clear of IRQ_STATUS.doorbell are swept across each other one cycle at a
  // time. Where they meet in one cycle the doorbell must win, so irq_o rises in every run.
  task automatic test_probe_doorbell_clear();
    int unsigned t = 6;
    int unsigned kept = 0;
    int unsigned cleared = 0;
    logic [1:0] resp;
    wait_init();
    axi_write(t, PageIrqEnable, 64'h4, resp);
    for (int offset = -10; offset <= 10; offset++) begin
      bit seen = 1'b0;
      bit done = 1'b0;
      fork
        begin
          fork
            begin
              if (offset > 0) wait_cycles(offset);
              csr_write(CsrDoorbell, t);
            end
            begin
              axi_result_t result;
              if (offset < 0) wait_cycles(-offset);
              wait_result(post_write(t, PageIrqStatus, 64'h4), result);
            end
          join
          wait_cycles(24);
          done = 1'b1;
        end
        while (!done) begin
          @(posedge clk);
          if (irq[t]) seen = 1'b1;
        end
      join
      if (!seen) error($sformatf("offset %0d: doorbell lost, irq_o never rose", offset));

      // the doorbell either outlived the clear or was cleared by it
      if (irq[t]) begin
        kept++;
        axi_write(t, PageIrqStatus, 64'h4, resp);
        wait_cycles(4);
        if (irq[t]) error($sformatf("offset %0d: irq_o high after a clear", offset));
      end else begin
        cleared++;
      end
      wait_cycles(4);
    end
    $display("doorbell kept in %0d runs, cleared in %0d", kept, cleared);
    if (kept == 0 || cleared == 0) error("the offsets did not sweep the doorbell across the clear");
    u_model.check_drained();
  endtask

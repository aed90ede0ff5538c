module cmg_cover_window (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       launch,
    input logic [6:0] launch_offset,
    input logic [2:0] launch_state,
    input logic       status_read,
    input logic [3:0] status_code,
    input logic       slverr_page_write,
    input logic       slverr_launch,
    input logic       slverr_offset_write,
    input logic       slverr_page_read,
    input logic       slverr_offset_read,
    input logic       status_shared,
    input logic       rel_clear_shared
);
  import cmg_pkg::*;

  // Each covergroup is sampled through sample() with arguments, called by its own instance.
  // With a clocking event instead, Verilator 5.052 makes every instance read the signals of
  // the first one, so only the first tile agent or slice was ever seen.

  // every launch register in every window state
  covergroup cg_window_launch with function sample (
      logic [6:0] register_offset, logic [2:0] window_state
  );
    cp_register: coverpoint register_offset {
      bins lock_acq = {WinLockAcq};
      bins lock_rel = {WinLockRel};
      bins amo = {WinAmo};
      bins wait_addr = {WinWaitAddr};
      bins range_add = {WinRangeAdd};
      bins range_begin = {WinRangeBegin};
      bins range_end = {WinRangeEnd};
      bins barrier = {WinBarrier};
    }
    cp_state: coverpoint window_state {
      bins idle = {3'd0};
      bins pending = {3'd1};
      bins done = {3'd2};
      bins hold_lock = {3'd3};
      bins hold_range = {3'd4};
      bins collecting = {3'd5};
    }
    x_register_state: cross cp_register, cp_state;
  endgroup

  // every status code a core can read
  covergroup cg_window_status with function sample (logic [3:0] read_code);
    cp_code: coverpoint read_code {
      bins idle = {StIdle};
      bins pending = {StPending};
      bins ok = {StOk};
      bins mismatch = {StMismatch};
      bins full = {StFull};
      bins ecc = {StEcc};
      bins no_next = {StNoNext};
      bins dup_lock = {StDupLock};
      bins not_held = {StNotHeld};
      bins misuse = {StMisuse};
      bins unsupported = {StUnsupported};
    }
  endgroup

  cg_window_launch u_launch = new;
  cg_window_status u_status = new;

  always @(posedge clk_i) begin
    if (rst_ni && launch) u_launch.sample(launch_offset, launch_state);
    if (rst_ni && status_read) u_status.sample(status_code);
  end

  // SLVERR causes
  cov_window_slverr_page_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slverr_page_write);
  cov_window_slverr_launch_state :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slverr_launch);
  cov_window_slverr_offset_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slverr_offset_write);
  cov_window_slverr_page_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slverr_page_read);
  cov_window_slverr_offset_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slverr_offset_read);

  // shared holds
  cov_window_rw_status_shared :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_read && status_shared);
  cov_window_rw_rel_clear_shared :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rel_clear_shared);

endmodule

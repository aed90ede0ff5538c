+incdir+dv/agent
+define+AGENT_TILE
rtl/cmg_pkg.sv
rtl/cmg_qlock_pkg.sv
rtl/cmg_fifo.sv
rtl/cmg_axi_sub.sv
rtl/cmg_gate_ctl.sv
rtl/cmg_agent_next.sv
rtl/cmg_agent_regs.sv
rtl/cmg_agent_window.sv
rtl/cmg_agent_msg.sv
rtl/cmg_recovery.sv
rtl/cmg_agent_core.sv
rtl/cmg_tile_agent.sv
dv/bfm/cmg_axi_master.sv
dv/bfm/cmg_clk_ctrl.sv
dv/agent/tb_agent.sv

+incdir+dv/agent
rtl/cmg_pkg.sv
rtl/cmg_qlock_pkg.sv
rtl/cmg_fifo.sv
rtl/cmg_agent_next.sv
rtl/cmg_agent_regs.sv
rtl/cmg_agent_window.sv
rtl/cmg_agent_msg.sv
rtl/cmg_recovery.sv
rtl/cmg_agent_core.sv
dv/agent/tb_agent.sv

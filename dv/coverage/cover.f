+define+CMG_COVER
dv/coverage/cmg_cover_next.sv
dv/coverage/cmg_cover_qlock_home.sv
dv/coverage/cmg_cover_window.sv
dv/coverage/cmg_cover_axi.sv
dv/coverage/cmg_cover_gate.sv
dv/coverage/cmg_cover_recovery.sv
dv/coverage/cmg_cover_noc_output.sv
dv/coverage/cmg_cover_log.sv
dv/coverage/cmg_cover_csr.sv
dv/coverage/cmg_cover_range.sv
dv/coverage/cmg_cover_amo.sv
dv/coverage/cmg_cover_waiter.sv
dv/coverage/cmg_cover_barrier.sv
dv/coverage/cmg_cover_bind.sv

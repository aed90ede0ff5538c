`verilator_config

// the package serves every unit, so each build leaves some of it unused
lint_off -rule UNUSEDPARAM -file "*rtl/cmg_pkg.sv"

// package functions take the whole build struct and read a few fields of it
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmg_pkg.sv"

// assertions disable on the reset and the register block drives PREADY from it,
// which Verilator counts as synchronous uses
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni'*"
lint_off -rule SYNCASYNCNET -file "*rtl/cmg_top.sv" -match "*'*chi_rst_n'*"

// the register block ignores PPROT
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmg_csr.sv" -match "*'apb_req_i'*"

// the NI slice outputs of a node without a slice are left open
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmg_top.sv" -match "*'slice_*"

// fifo occupancy outputs are left open where only the handshake is used
lint_off -rule PINCONNECTEMPTY -file "*rtl/*.sv" -match "*'count_o'*"

// units read the configuration fields that concern them
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmg_agent_next.sv" -match "*'csr_cfg_i'*"

// payload views of package structs, whose other fields serve other messages
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmg_agent_next.sv" -match "*'fwd_payload'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmg_agent_next.sv" -match "*'rsp_payload'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmg_agent_window.sv" -match "*'rsp_payload'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmg_qlock_home.sv" -match "*'s0_payload'*"

// local copies of a NEXT register, of which each message reads a few fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmg_agent_next.sv" -match "*'held'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmg_agent_next.sv" -match "*'sender'*"

// lock addresses are 8-byte aligned, and the window checks the low bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmg_agent_next.sv" -match "*'acq_addr_i'*"

// requests answered from the header alone
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmg_slice_local.sv" -match "*'req_i'*"

// helper functions take a whole struct and read a few fields of it
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmg_axi_sub.sv" -match "*Bits of function variable*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmg_agent_window.sv" -match "*Bits of function variable*"

// a unit reads only its own fields of the register configuration
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmg_amo_unit.sv" -match "*'csr_cfg_i'*"

// range home stages read the fields of the request and operation that concern them
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmg_range_front.sv" -match "*'cmp_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmg_range_front.sv" -match "*'dec_op_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmg_range_entries.sv" -match "*'in_i'*"

// the AMO unit's CHI answer output stays open until the CHI port is placed in the slice
lint_off -rule PINCONNECTEMPTY -file "*rtl/cmg_slice.sv" -match "*'chi_ans_*"

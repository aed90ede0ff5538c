// directed CHI tests

function automatic bit chi_known(string name);
  return name inside {"top_chi_link"};
endfunction

task automatic chi_test(string name);
  case (name)
    "top_chi_link": test_chi_link();
    default: abort("unknown CHI test");
  endcase
endtask

// links of every slice up after reset and a read of each slice's first word
task automatic test_chi_link();
  cmg_chi_partner_pkg::chi_record_t record;
  wait_init();
  for (int unsigned s = 0; s < NumSlices; s++) begin
    chi_run(s, g_chi[0].u_partner.read_request(chi_txn(), 48'(s * SliceSyncBytes), 3'd3), record);
    if (record.aborted || cmg_chi_partner_pkg::ReqReadNoSnp != record.request.opcode)
      error($sformatf("slice %0d ReadNoSnp not completed", s));
  end
  u_model.check_drained();
endtask

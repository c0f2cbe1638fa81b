// Health and power tests: bad paths, parking, consolidation and wake

function automatic string power_test_name(input int index);
  return $sformatf("power_%0d", index);
endfunction

task automatic power_test(input int index);
  check(1'b0, $sformatf("no power test %0d", index));
endtask

// Register and control tests: the register map at the top, interrupts, protocol model cases

function automatic string control_test_name(input int index);
  return $sformatf("control_%0d", index);
endfunction

task automatic control_test(input int index);
  check(1'b0, $sformatf("no control test %0d", index));
endtask

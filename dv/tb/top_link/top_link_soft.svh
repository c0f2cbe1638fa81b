// Soft path tests: escalated blocks through the queue and the soft decoders

function automatic string soft_test_name(input int index);
  return $sformatf("soft_%0d", index);
endfunction

task automatic soft_test(input int index);
  check(1'b0, $sformatf("no soft test %0d", index));
endtask

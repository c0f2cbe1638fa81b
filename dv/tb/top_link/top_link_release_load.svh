// Placeholder, replaced by the test itself
task automatic release_escalation_load();
  check(1'b0, "release_escalation_load is not written yet");
endtask

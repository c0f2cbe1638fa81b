// Placeholder, replaced by the test itself
task automatic release_timeout_flush();
  check(1'b0, "release_timeout_flush is not written yet");
endtask

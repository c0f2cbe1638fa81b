// Payload words shared by the writers, readers and reference model of the flit store bench
package flit_store_pkg;

  function automatic logic [511:0] flit_store_payload(input int id, input int word);
    logic [511:0] value;
    logic [ 31:0] lane;
    for (int index = 0; index < 16; index++) begin
      lane = 32'(id) * 32'h9e3779b1 ^ 32'(word + 1) * 32'h85ebca6b ^ 32'(index) * 32'hc2b2ae35;
      value[index*32+:32] = lane ^ (lane >> 13);
    end
    return value;
  endfunction

endpackage

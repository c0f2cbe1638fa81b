// Checker for tro_crc32_state against a bit-serial CRC-32 update over zeros
module tro_crc32_state_chk #(
    parameter DATA_W = 8
) (
    input logic [31:0] crc_in,
    input logic [31:0] crc_term
);

  function automatic logic [31:0] serial_term(input logic [31:0] state);
    logic [31:0] crc = state;
    for (int index = 0; index < DATA_W; index++) begin
      logic feedback = crc[0];
      crc = crc >> 1;
      if (feedback) crc = crc ^ 32'hedb88320;
    end
    return crc;
  endfunction

  always_comb begin
    if (!$isunknown(crc_in)) begin
      a_state_term :
      assert final (crc_term == serial_term(crc_in))
      else $error("tro_crc32_state: term %h, expected %h", crc_term, serial_term(crc_in));
    end
  end

endmodule

bind tro_crc32_state tro_crc32_state_chk #(
    .DATA_W(DATA_W)
) u_tro_crc32_state_chk (
    .crc_in  (crc_in),
    .crc_term(crc_term)
);

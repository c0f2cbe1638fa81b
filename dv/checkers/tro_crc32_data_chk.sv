// Checker for tro_crc32_data against a bit-serial CRC-32 update
module tro_crc32_data_chk #(
    parameter DATA_W = 8
) (
    input logic [DATA_W-1:0] data,
    input logic [      31:0] crc_term
);

  function automatic logic [31:0] serial_term(input logic [DATA_W-1:0] bits);
    logic [31:0] crc = '0;
    for (int index = 0; index < DATA_W; index++) begin
      logic feedback = crc[0] ^ bits[index];
      crc = crc >> 1;
      if (feedback) crc = crc ^ 32'hedb88320;
    end
    return crc;
  endfunction

  always_comb begin
    if (!$isunknown(data)) begin
      a_data_term :
      assert final (crc_term == serial_term(data))
      else $error("tro_crc32_data: term %h, expected %h", crc_term, serial_term(data));
    end
  end

endmodule

bind tro_crc32_data tro_crc32_data_chk #(
    .DATA_W(DATA_W)
) u_tro_crc32_data_chk (
    .data    (data),
    .crc_term(crc_term)
);

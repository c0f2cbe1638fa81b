// CRC-32 step over DATA_W data bits, zlib bit order, on the raw register.
// The caller starts from 32'hffffffff and inverts the final value as zlib does.
module tro_crc32_step #(
    parameter DATA_W = 8
) (
    input  wire [      31:0] crc_in,
    input  wire [DATA_W-1:0] data,
    output wire [      31:0] crc_out
);

  wire [31:0] state_term;
  wire [31:0] data_term;

  tro_crc32_state #(
      .DATA_W(DATA_W)
  ) u_state (
      .crc_in  (crc_in),
      .crc_term(state_term)
  );

  tro_crc32_data #(
      .DATA_W(DATA_W)
  ) u_data (
      .data    (data),
      .crc_term(data_term)
  );

  assign crc_out = state_term ^ data_term;

endmodule

module tnd_crc32 #(
    parameter int DATA_W = 16
) (
    input  logic [      31:0] i_crc,
    input  logic [DATA_W-1:0] i_data,
    output logic [      31:0] o_crc
);

  // ieee 802.3, reflected: data bit 0 enters first
  localparam logic [31:0] POLY = 32'hEDB8_8320;

  always_comb begin
    logic [31:0] crc;
    crc = i_crc;
    for (int b = 0; b < DATA_W; b++) begin
      crc = (crc >> 1) ^ ((crc[0] ^ i_data[b]) ? POLY : 32'h0);
    end
    o_crc = crc;
  end

endmodule

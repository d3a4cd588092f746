// ============================================================================
// mtk_crc16.v : CRC-16 update by one bit, MSB first
// ============================================================================
`include "mtk_defs.vh"

module mtk_crc16 (
    input  wire [15:0] crc,
    input  wire        data_bit,
    output wire [15:0] crc_next
);

  wire feedback = crc[15] ^ data_bit;

  assign crc_next = {crc[14:0], 1'b0} ^ (feedback ? `MTK_CRC_POLY : 16'h0000);

endmodule

// Byte-strobed merge of new data into a register word.
module csw_byte_merge #(
    parameter DATA_WIDTH = 32
) (
    input  wire [  DATA_WIDTH-1:0] old_word,
    input  wire [  DATA_WIDTH-1:0] new_word,
    input  wire [DATA_WIDTH/8-1:0] strobe,
    output wire [  DATA_WIDTH-1:0] merged_word
);

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < DATA_WIDTH / 8; byte_index = byte_index + 1) begin : g_byte
      assign merged_word[byte_index*8+:8] = strobe[byte_index] ? new_word[byte_index*8+:8] :
          old_word[byte_index*8+:8];
    end
  endgenerate

endmodule

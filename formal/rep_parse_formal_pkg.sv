// Parser state numbering and CRC helper shared by the fuse proof harnesses.
package rep_parse_formal_pkg;

  // parser states, as numbered in shk_rep_parse
  localparam logic [2:0] PARSE_START = 3'd0;
  localparam logic [2:0] PARSE_INDEX = 3'd1;
  localparam logic [2:0] PARSE_ENABLES = 3'd2;
  localparam logic [2:0] PARSE_BODY = 3'd3;
  localparam logic [2:0] PARSE_END = 3'd4;
  localparam logic [2:0] PARSE_ERROR = 3'd5;

  // CRC after the first count received CRC bits, MSB first
  function automatic logic [7:0] crc_feed(input logic [7:0] crc, input logic [7:0] received,
                                          input logic [5:0] count);
    logic feedback;
    for (int k = 7; k >= 0; k--) begin
      if (k < int'(count)) begin
        feedback = crc[7] ^ received[k];
        crc = {crc[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
      end
    end
    return crc;
  endfunction

endpackage

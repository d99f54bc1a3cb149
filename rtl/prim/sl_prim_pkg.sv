// Definitions shared by the primitives of every Shoreline block.
package sl_prim_pkg;

  // FAST-COMMAND CODE
  // The 16 codewords of the (8,4) extended Hamming code, minimum distance
  // four. Codeword i has i in its upper four bits.
  localparam int unsigned FcmdCodes = 16;
  localparam logic [FcmdCodes-1:0][7:0] FcmdCodewords = {
    8'hFF,
    8'hE1,
    8'hD2,
    8'hCC,
    8'hB4,
    8'hAA,
    8'h99,
    8'h87,
    8'h78,
    8'h66,
    8'h55,
    8'h4B,
    8'h33,
    8'h2D,
    8'h1E,
    8'h00
  };

  // Each block decodes its own subset of the named codewords.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned FcmdIdxIdle = 0;
  localparam int unsigned FcmdIdxOrbitStart = 1;
  localparam int unsigned FcmdIdxLinkReset = 2;
  localparam int unsigned FcmdIdxCounterReset = 3;
  localparam int unsigned FcmdIdxTrigger = 4;
  localparam int unsigned FcmdIdxResync = 5;
  /* verilator lint_on UNUSEDPARAM */

  // REGISTER BUS (I2C target to register file)
  typedef struct packed {
    logic valid;
    logic write;
    logic [15:0] addr;
    logic [7:0] wdata;
  } sl_reg_req_t;

  typedef struct packed {
    logic [7:0] rdata;
    logic       err;    // address unmapped or write refused
  } sl_reg_rsp_t;

  localparam int unsigned CrcW = 8;

  // FUNCTIONS

  // Check bits of an extended Hamming SEC-DED code over k data bits
  function automatic int unsigned sl_ecc_bits(input int unsigned k);
    int unsigned r;
    r = 1;
    while ((1 << r) < k + r + 1) begin
      r++;
    end
    return r + 1;
  endfunction

endpackage

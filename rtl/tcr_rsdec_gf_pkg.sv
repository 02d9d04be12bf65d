// GF(2^10) arithmetic shared by the RS correction engine.
package tcr_rsdec_gf_pkg;
  import tcr_pkg::*;

  localparam int unsigned GF_GROUP = (1 << SYM_W) - 1;  // order of the multiplicative group

  // PRODUCT
  function automatic logic [SYM_W-1:0] gf_mul(input logic [SYM_W-1:0] a, input logic [SYM_W-1:0] b);
    logic [SYM_W-1:0] shifted;
    gf_mul  = '0;
    shifted = a;
    for (int k = 0; k < SYM_W; k++) begin
      if (b[k]) begin
        gf_mul = gf_mul ^ shifted;
      end
      shifted = {shifted[SYM_W-2:0], 1'b0} ^ (shifted[SYM_W-1] ? GF_POLY[SYM_W-1:0] : '0);
    end
  endfunction

  // CONSTANTS
  // alpha^n for any n >= 0, by square and multiply.
  function automatic logic [SYM_W-1:0] gf_alpha(input int unsigned n);
    logic        [SYM_W-1:0] base;
    int unsigned             exponent;
    gf_alpha = SYM_W'(1);
    base     = SYM_W'(2);
    exponent = n % GF_GROUP;
    for (int k = 0; k < SYM_W; k++) begin
      if (((exponent >> k) & 1) != 0) begin
        gf_alpha = gf_mul(gf_alpha, base);
      end
      base = gf_mul(base, base);
    end
  endfunction

  typedef logic [SYM_W-1:0][SYM_W-1:0] basis_t;

  function automatic basis_t square_basis();
    for (int k = 0; k < SYM_W; k++) begin
      square_basis[k] = gf_alpha(2 * k);
    end
  endfunction

  localparam basis_t SQUARE_BASIS = square_basis();

  // SQUARE
  // Squaring is linear over GF(2), so it is an XOR network rather than a
  // general product.
  function automatic logic [SYM_W-1:0] gf_square(input logic [SYM_W-1:0] a);
    gf_square = '0;
    for (int k = 0; k < SYM_W; k++) begin
      if (a[k]) begin
        gf_square = gf_square ^ SQUARE_BASIS[k];
      end
    end
  endfunction

  function automatic logic [SYM_W-1:0] gf_square_n(input logic [SYM_W-1:0] a,
                                                   input int unsigned times);
    gf_square_n = a;
    for (int unsigned k = 0; k < times; k++) begin
      gf_square_n = gf_square(gf_square_n);
    end
  endfunction

endpackage

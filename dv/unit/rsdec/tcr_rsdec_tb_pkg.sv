// Reference arithmetic and sector builder for the RS decoder unit testbench.
package tcr_rsdec_tb_pkg;
  import tcr_pkg::*;

  localparam int unsigned USER_BYTES = USER_BITS / 8;
  localparam int unsigned FIELD_ORDER = 1 << SYM_W;
  localparam int unsigned GROUP_ORDER = FIELD_ORDER - 1;

  // GF(2^10) LOG TABLES
  int unsigned gf_exp[2*GROUP_ORDER];
  int unsigned gf_log[FIELD_ORDER];
  int unsigned rs_gen[RS_PARITY+1];  // generator coefficient of x^k at k

  function automatic int unsigned gf_mul(int unsigned a, int unsigned b);
    if (a == 0 || b == 0) return 0;
    return gf_exp[gf_log[a]+gf_log[b]];
  endfunction

  function automatic void gf_init();
    int unsigned value = 1;
    for (int unsigned i = 0; i < GROUP_ORDER; i++) begin
      gf_exp[i] = value;
      gf_exp[i+GROUP_ORDER] = value;
      gf_log[value] = i;
      value = value << 1;
      if (value >= FIELD_ORDER) value = value ^ int'(GF_POLY);
    end
    // g(x) = (x + alpha^1)(x + alpha^2)...(x + alpha^40)
    rs_gen = '{default: 0};
    rs_gen[0] = 1;
    for (int unsigned i = 0; i < RS_PARITY; i++) begin
      int unsigned root = gf_exp[i+RS_FIRST_ROOT];
      for (int k = int'(i) + 1; k >= 0; k--) begin
        rs_gen[k] = gf_mul(rs_gen[k], root) ^ (k > 0 ? rs_gen[k-1] : 0);
      end
    end
  endfunction

  // CRC-32, reflected, one bit at a time
  function automatic logic [31:0] crc32(input byte unsigned data[]);
    logic [31:0] crc = '1;
    foreach (data[i]) begin
      crc = crc ^ 32'(data[i]);
      for (int b = 0; b < 8; b++) begin
        crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  // SECTOR
  class rs_sector;
    string               name;
    byte unsigned        user           [ USER_BYTES];
    logic         [31:0] pad;
    int unsigned         sym            [SECTOR_SYMS];
    int unsigned         syn            [INTERLEAVES] [RS_PARITY];
    byte unsigned        exp_data       [ USER_BYTES];
    bit                  exp_fail;
    // filled in by the testbench as the sector runs
    bit                  dropped;
    int unsigned         seq;
    bit                  overrun_before;
    longint              lr_cycle;

    function new(string name);
      this.name = name;
    endfunction

    function automatic bit data_bit(int unsigned n);
      if (n < USER_BITS) return user[n/8][7-(n%8)];
      return pad[31-(n-USER_BITS)];
    endfunction

    // User bytes and pad to data symbols, then the check symbols of each interleave
    function automatic void encode();
      int unsigned rem[RS_PARITY];
      for (int unsigned p = 0; p < DATA_SYMS; p++) begin
        sym[p] = 0;
        for (int unsigned k = 0; k < SYM_W; k++) begin
          sym[p] = (sym[p] << 1) | data_bit(p * SYM_W + k);
        end
      end
      for (int unsigned il = 0; il < INTERLEAVES; il++) begin
        rem = '{default: 0};
        for (int unsigned j = 0; j < DATA_SYMS / INTERLEAVES; j++) begin
          int unsigned feedback = sym[INTERLEAVES*j+il] ^ rem[RS_PARITY-1];
          for (int k = RS_PARITY - 1; k > 0; k--) begin
            rem[k] = rem[k-1] ^ gf_mul(feedback, rs_gen[k]);
          end
          rem[0] = gf_mul(feedback, rs_gen[0]);
        end
        for (int unsigned c = 0; c < RS_PARITY; c++) begin
          sym[DATA_SYMS+INTERLEAVES*c+il] = rem[RS_PARITY-1-c];
        end
      end
    endfunction

    // Random user data with its CRC in the pad, or with a wrong pad
    function automatic void fill_random(bit bad_crc = 0);
      foreach (user[i]) user[i] = 8'($urandom());
      pad = crc32(user);
      if (bad_crc) pad = pad ^ (32'h1 << $urandom_range(0, 31));
      encode();
    endfunction

    function automatic void corrupt(int unsigned p);
      sym[p] = sym[p] ^ $urandom_range(1, GROUP_ORDER);
    endfunction

    // Syndromes, output bytes and fail flag of the symbols as sent
    function automatic void predict();
      logic [31:0] pad_rx;
      bit          bits   [USER_BITS+PAD_BITS];
      exp_fail = 0;
      for (int unsigned il = 0; il < INTERLEAVES; il++) begin
        for (int unsigned j = 0; j < RS_PARITY; j++) begin
          int unsigned s = 0;
          for (int unsigned p = il; p < SECTOR_SYMS; p += INTERLEAVES) begin
            int unsigned degree = RS_N - 1 - p / INTERLEAVES;
            if (sym[p] != 0) begin
              s = s ^ gf_exp[(gf_log[sym[p]]+(j+RS_FIRST_ROOT)*degree)%GROUP_ORDER];
            end
          end
          syn[il][j] = s;
          if (s != 0) exp_fail = 1;
        end
      end
      for (int unsigned n = 0; n < USER_BITS + PAD_BITS; n++) begin
        bits[n] = sym[n/SYM_W][SYM_W-1-(n%SYM_W)];
      end
      foreach (exp_data[i]) begin
        for (int b = 0; b < 8; b++) exp_data[i][7-b] = bits[8*i+b];
      end
      for (int k = 0; k < PAD_BITS; k++) pad_rx[31-k] = bits[USER_BITS+k];
      if (crc32(exp_data) != pad_rx) exp_fail = 1;
    endfunction

    function automatic bit syndromes_zero();
      foreach (syn[i, j]) if (syn[i][j] != 0) return 0;
      return 1;
    endfunction
  endclass

endpackage

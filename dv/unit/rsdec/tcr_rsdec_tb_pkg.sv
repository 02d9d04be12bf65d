// Reference arithmetic, reference decoder and sector builder for the RS decoder unit testbench.
package tcr_rsdec_tb_pkg;
  import tcr_pkg::*;

  localparam int unsigned USER_BYTES = USER_BITS / 8;
  localparam int unsigned FIELD_ORDER = 1 << SYM_W;
  localparam int unsigned GROUP_ORDER = FIELD_ORDER - 1;
  localparam int unsigned POLY_LEN = 2 * RS_PARITY + 2;
  localparam int unsigned PAD_INDEX = RS_K - 1;  // index of the pad symbols in every interleave

  typedef int unsigned poly_t[POLY_LEN];  // coefficient of x^k at k

  // Position classes for the pattern builder
  typedef enum int {
    PICK_ANY,
    PICK_DATA,
    PICK_CHECK,
    PICK_STRADDLE,
    PICK_HIGH
  } pick_e;

  // GF(2^10) LOG TABLES
  int unsigned gf_exp[2*GROUP_ORDER];
  int unsigned gf_log[FIELD_ORDER];
  int unsigned rs_gen[RS_PARITY+1];  // generator coefficient of x^k at k

  function automatic int unsigned gf_mul(int unsigned a, int unsigned b);
    if (a == 0 || b == 0) return 0;
    return gf_exp[gf_log[a]+gf_log[b]];
  endfunction

  function automatic int unsigned gf_div(int unsigned a, int unsigned b);
    if (a == 0) return 0;
    return gf_exp[(gf_log[a]+GROUP_ORDER-gf_log[b])%GROUP_ORDER];
  endfunction

  // alpha^n for any integer n
  function automatic int unsigned gf_pow(longint n);
    longint r = n % longint'(GROUP_ORDER);
    if (r < 0) r += GROUP_ORDER;
    return gf_exp[r];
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

  // POLYNOMIALS
  function automatic int poly_degree(const ref poly_t p);
    for (int k = POLY_LEN - 1; k >= 0; k--) if (p[k] != 0) return k;
    return -1;
  endfunction

  function automatic int unsigned poly_eval(const ref poly_t p, int unsigned x);
    int unsigned acc = 0;
    for (int k = POLY_LEN - 1; k >= 0; k--) acc = gf_mul(acc, x) ^ p[k];
    return acc;
  endfunction

  function automatic poly_t poly_mul(const ref poly_t a, const ref poly_t b);
    poly_t r = '{default: 0};
    for (int i = 0; i < POLY_LEN; i++) begin
      if (a[i] == 0) continue;
      for (int k = 0; i + k < POLY_LEN; k++) r[i+k] ^= gf_mul(a[i], b[k]);
    end
    return r;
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

  // Symbol p starts at stream bit 10p, and a slot word holds 128 stream bits.
  function automatic bit straddles(int unsigned p);
    return (p * SYM_W) % SLOT_DATA_W > SLOT_DATA_W - SYM_W;
  endfunction

  // SECTOR
  class rs_sector;
    string name;
    byte unsigned user[USER_BYTES];
    logic [31:0] pad;
    int unsigned orig[SECTOR_SYMS];  // as written
    int unsigned sym[SECTOR_SYMS];  // as received
    int unsigned erase[INTERLEAVES][$];  // indices j, in list order
    int unsigned syn[INTERLEAVES][RS_PARITY];
    // reference decode
    int unsigned dec[SECTOR_SYMS];
    bit rs_fail[INTERLEAVES];
    byte unsigned exp_data[USER_BYTES];
    bit exp_fail;
    int unsigned exp_corrected;
    int unsigned exp_erasures;
    bit crc_ok;
    // filled in by the testbench as the sector runs
    bit dropped;
    int unsigned seq;
    bit overrun_before;
    longint lr_cycle;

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
      orig = sym;
      foreach (erase[il]) erase[il].delete();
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

    function automatic bit erased(int unsigned il, int unsigned j);
      for (int k = 0; k < erase[il].size(); k++) if (erase[il][k] == j) return 1;
      return 0;
    endfunction

    // Adds index j of interleave il to the erasure list, with a wrong value or not
    function automatic void add_erasure(int unsigned il, int unsigned j, bit wrong);
      if (!erased(il, j)) erase[il].push_back(j);
      if (wrong) corrupt(INTERLEAVES * j + il);
    endfunction

    // Errors outside the erasure list
    function automatic int unsigned errors(int unsigned il);
      int unsigned n = 0;
      for (int unsigned j = 0; j < RS_N; j++) begin
        if (sym[INTERLEAVES*j+il] != orig[INTERLEAVES*j+il] && !erased(il, j)) n++;
      end
      return n;
    endfunction

    function automatic bit within_capacity();
      foreach (erase[il]) begin
        if (2 * errors(il) + erase[il].size() > RS_PARITY) return 0;
      end
      return 1;
    endfunction

    // Symbols that differ from the written sector
    function automatic int unsigned changed();
      int unsigned n = 0;
      foreach (sym[p]) if (sym[p] != orig[p]) n++;
      return n;
    endfunction

    function automatic void syndromes();
      for (int unsigned il = 0; il < INTERLEAVES; il++) begin
        for (int unsigned m = 0; m < RS_PARITY; m++) begin
          int unsigned s = 0;
          for (int unsigned p = il; p < SECTOR_SYMS; p += INTERLEAVES) begin
            int unsigned degree = RS_N - 1 - p / INTERLEAVES;
            if (sym[p] != 0) begin
              s = s ^ gf_exp[(gf_log[sym[p]]+(m+RS_FIRST_ROOT)*degree)%GROUP_ORDER];
            end
          end
          syn[il][m] = s;
        end
      end
    endfunction

    // Errata locator by Forney syndromes and Massey's algorithm, then a full
    // search of the 860 positions and the error values. Returns the number of
    // nonzero values, or -1 if the interleave fails.
    function automatic int decode_interleave(int unsigned il);
      int unsigned s = erase[il].size();
      poly_t gamma = '{default: 0};
      poly_t conn = '{default: 0};
      poly_t prev = '{default: 0};
      poly_t lambda;
      poly_t omega = '{default: 0};
      int unsigned fsyn[RS_PARITY+1];
      int length = 0;
      int shift = 1;
      int unsigned last = 1;
      int degree;
      int roots = 0;
      int nonzero = 0;
      int unsigned value[int unsigned];

      gamma[0] = 1;
      for (int k = 0; k < erase[il].size(); k++) begin
        poly_t factor = '{default: 0};
        factor[0] = 1;
        factor[1] = gf_pow(RS_N - 1 - erase[il][k]);
        gamma = poly_mul(gamma, factor);
      end

      // T_i = sum_k gamma_k S_(i+s-k), i = 1 to 40 - s
      for (int i = 1; i + int'(s) <= RS_PARITY; i++) begin
        fsyn[i] = 0;
        for (int k = 0; k <= int'(s); k++) fsyn[i] ^= gf_mul(gamma[k], syn[il][i+s-k-1]);
      end

      conn[0] = 1;
      prev[0] = 1;
      for (int n = 0; n + int'(s) < RS_PARITY; n++) begin
        int unsigned d = fsyn[n+1];
        for (int i = 1; i <= length; i++) d ^= gf_mul(conn[i], fsyn[n+1-i]);
        if (d == 0) begin
          shift++;
        end else begin
          poly_t next = conn;
          int unsigned scale = gf_div(d, last);
          for (int k = 0; k + shift < POLY_LEN; k++) next[k+shift] ^= gf_mul(scale, prev[k]);
          if (2 * length <= n) begin
            prev   = conn;
            length = n + 1 - length;
            last   = d;
            shift  = 1;
          end else begin
            shift++;
          end
          conn = next;
        end
      end
      lambda = poly_mul(conn, gamma);
      degree = poly_degree(lambda);

      for (int i = 0; i < RS_PARITY; i++) begin
        for (int k = 0; k <= i; k++) omega[i] ^= gf_mul(lambda[k], syn[il][i-k]);
      end

      for (int unsigned n = 0; n < RS_N; n++) begin
        int unsigned x = gf_pow(-longint'(n));
        if (poly_eval(lambda, x) == 0) begin
          int unsigned deriv = 0;
          for (int k = POLY_LEN - 1; k >= 1; k--) begin
            deriv = gf_mul(deriv, x) ^ (k % 2 == 1 ? lambda[k] : 0);
          end
          // deriv now holds sum over odd k of lambda_k x^(k-1)
          if (deriv == 0) return -1;
          value[RS_N-1-n] = gf_div(poly_eval(omega, x), deriv);
          roots++;
        end
      end
      if (roots != degree || 2 * degree > RS_PARITY + int'(s)) return -1;

      foreach (value[j]) begin
        dec[INTERLEAVES*j+il] ^= value[j];
        if (value[j] != 0) nonzero++;
      end
      return nonzero;
    endfunction

    // Syndromes, reference decode, output bytes, fail flag and counts
    function automatic void predict();
      logic [31:0] pad_dec;
      bit          bits    [USER_BITS+PAD_BITS];
      syndromes();
      dec = sym;
      exp_fail = 0;
      exp_corrected = 0;
      exp_erasures = 0;
      for (int unsigned il = 0; il < INTERLEAVES; il++) begin
        int fixed = decode_interleave(il);
        rs_fail[il] = fixed < 0;
        if (fixed < 0) exp_fail = 1;
        else exp_corrected += fixed;
        exp_erasures += erase[il].size();
      end
      for (int unsigned n = 0; n < USER_BITS + PAD_BITS; n++) begin
        bits[n] = dec[n/SYM_W][SYM_W-1-(n%SYM_W)];
      end
      foreach (exp_data[i]) begin
        for (int b = 0; b < 8; b++) exp_data[i][7-b] = bits[8*i+b];
      end
      for (int k = 0; k < PAD_BITS; k++) pad_dec[31-k] = bits[USER_BITS+k];
      crc_ok = crc32(exp_data) == pad_dec;
      if (!crc_ok) exp_fail = 1;
    endfunction

    function automatic bit syndromes_zero();
      foreach (syn[i, j]) if (syn[i][j] != 0) return 0;
      return 1;
    endfunction

    function automatic bit restored();
      return dec == orig;
    endfunction

    // PATTERNS
    function automatic bit pick_ok(int unsigned il, int unsigned j, pick_e pick);
      case (pick)
        PICK_DATA: return j < RS_K;
        PICK_CHECK: return j >= RS_K;
        PICK_STRADDLE: return j < RS_K && straddles(INTERLEAVES * j + il);
        PICK_HIGH: return j >= RS_N - 80;
        default: return 1;
      endcase
    endfunction

    // Indices of interleave il in the class, not yet erased or wrong, shuffled
    function automatic void candidates(int unsigned il, pick_e pick, ref int unsigned list[$]);
      list.delete();
      for (int unsigned j = 0; j < RS_N; j++) begin
        if (pick_ok(
                il, j, pick
            ) && !erased(
                il, j
            ) && sym[INTERLEAVES*j+il] == orig[INTERLEAVES*j+il]) begin
          list.push_back(j);
        end
      end
      list.shuffle();
    endfunction

    // s erasures (each wrong with probability wrong_pct) and e errors outside them
    function automatic void pattern(int unsigned il, int unsigned e, int unsigned s,
                                    pick_e pick = PICK_ANY, int unsigned wrong_pct = 50);
      int unsigned list[$];
      candidates(il, pick, list);
      for (int unsigned k = 0; k < s && list.size() != 0; k++) begin
        add_erasure(il, list.pop_front(), $urandom_range(0, 99) < wrong_pct);
      end
      for (int unsigned k = 0; k < e && list.size() != 0; k++) begin
        corrupt(INTERLEAVES * list.pop_front() + il);
      end
    endfunction
  endclass

endpackage

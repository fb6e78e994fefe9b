package wdw_spill_pkg;

  localparam int unsigned BYTE_W = 8;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned BLOCK_W = 128;
  localparam int unsigned KEY_W = 256;
  localparam int unsigned IV_W = 96;
  localparam int unsigned MSG_BLOCKS_W = 16;

  localparam int unsigned AES_ROUNDS = 14;
  localparam int unsigned ROUND_KEYS = AES_ROUNDS + 1;
  localparam int unsigned ROUND_W = $clog2(ROUND_KEYS);

  typedef logic [BLOCK_W-1:0] block_t;

  // what a block in the AES pipeline is for
  typedef enum logic [1:0] {
    AES_KEYSTREAM = 2'd0,
    AES_TAG_MASK  = 2'd1,
    AES_HASH_KEY  = 2'd2
  } aes_kind_e;

  typedef enum logic [2:0] {
    KEY_NONE,
    KEY_EXPAND,
    KEY_HASH_ISSUE,
    KEY_HASH_WAIT,
    KEY_READY
  } key_state_e;

  // S-box in GF((2^4)^2)
  //
  // GF(2^4) is GF(2)[x]/(x^4 + x + 1) and GF(2^8) is GF(2^4)[y]/(y^2 + y + 0xa). The basis
  // x^0..x^3, y x^0..y x^3 maps to the AES field with x = 0xe0 and y = 0xa2. Row i of a matrix
  // holds the input bits whose parity is output bit i. FROM_TOWER includes the affine map.
  localparam logic [3:0] TOWER_LAMBDA = 4'ha;
  localparam logic [7:0] SBOX_CONST = 8'h63;

  localparam logic [7:0] TO_TOWER[8] = '{
      8'b10100101,
      8'b11100100,
      8'b00000100,
      8'b00011000,
      8'b10100010,
      8'b00001100,
      8'b11010010,
      8'b10100000
  };

  localparam logic [7:0] FROM_TOWER[8] = '{
      8'b10101111,
      8'b00010011,
      8'b11101101,
      8'b01001111,
      8'b00011001,
      8'b01100110,
      8'b01110000,
      8'b00001110
  };

  function automatic logic [7:0] to_tower(logic [7:0] x);
    logic [7:0] y;
    for (int i = 0; i < 8; i++) begin
      y[i] = ^(TO_TOWER[i] & x);
    end
    return y;
  endfunction

  function automatic logic [7:0] from_tower(logic [7:0] x);
    logic [7:0] y;
    for (int i = 0; i < 8; i++) begin
      y[i] = ^(FROM_TOWER[i] & x);
    end
    return y;
  endfunction

  function automatic logic [3:0] gf16_mul(logic [3:0] a, logic [3:0] b);
    logic [6:0] product;
    product = '0;
    for (int i = 0; i < 4; i++) begin
      if (b[i]) begin
        product = product ^ (7'(a) << i);
      end
    end
    // x^4 = x + 1
    return product[3:0] ^ (product[4] ? 4'b0011 : 4'b0000) ^ (product[5] ? 4'b0110 : 4'b0000)
        ^ (product[6] ? 4'b1100 : 4'b0000);
  endfunction

  // inverse in GF(2^4), zero to zero
  function automatic logic [3:0] gf16_inv(logic [3:0] a);
    unique case (a)
      4'h0: return 4'h0;
      4'h1: return 4'h1;
      4'h2: return 4'h9;
      4'h3: return 4'he;
      4'h4: return 4'hd;
      4'h5: return 4'hb;
      4'h6: return 4'h7;
      4'h7: return 4'h6;
      4'h8: return 4'hf;
      4'h9: return 4'h2;
      4'ha: return 4'hc;
      4'hb: return 4'h5;
      4'hc: return 4'ha;
      4'hd: return 4'h4;
      4'he: return 4'h3;
      default: return 4'h8;
    endcase
  endfunction

  // (a y + b)^-1 = (a y + a + b) / (a^2 lambda + a b + b^2)
  function automatic logic [7:0] sbox(logic [7:0] x);
    logic [7:0] tower;
    logic [3:0] high;
    logic [3:0] low;
    logic [3:0] norm;
    logic [3:0] norm_inv;
    tower = to_tower(x);
    high = tower[7:4];
    low = tower[3:0];
    norm = gf16_mul(gf16_mul(high, high), TOWER_LAMBDA) ^ gf16_mul(high, low) ^ gf16_mul(low, low);
    norm_inv = gf16_inv(norm);
    return from_tower({gf16_mul(high, norm_inv), gf16_mul(high ^ low, norm_inv)}) ^ SBOX_CONST;
  endfunction

  function automatic logic [WORD_W-1:0] sub_word(logic [WORD_W-1:0] word);
    logic [WORD_W-1:0] result;
    for (int i = 0; i < WORD_W / BYTE_W; i++) begin
      result[i*BYTE_W+:BYTE_W] = sbox(word[i*BYTE_W+:BYTE_W]);
    end
    return result;
  endfunction

  // GCM numbers the bits of a block from the most significant bit of byte 0, so each byte is
  // reversed to give coefficient i of the field element at bit i
  function automatic block_t gcm_bit_order(block_t block);
    block_t result;
    for (int i = 0; i < BLOCK_W / BYTE_W; i++) begin
      for (int b = 0; b < BYTE_W; b++) begin
        result[i*BYTE_W+BYTE_W-1-b] = block[i*BYTE_W+b];
      end
    end
    return result;
  endfunction

endpackage

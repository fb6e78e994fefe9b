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

  // The depth-16 circuit of Boyar and Peralta (A depth-16 circuit for the AES S-box), with 94 XOR
  // or XNOR and 34 AND gates. Index 0 of u and s is the most significant bit of the byte.
  function automatic logic [7:0] sbox(logic [7:0] x);
    logic [ 7:0] u;
    logic [27:1] t;
    logic [63:1] m;
    logic [29:0] l;
    logic [ 7:0] s;
    logic [ 7:0] y;
    for (int i = 0; i < 8; i++) begin
      u[i] = x[7-i];
    end

    // top linear layer
    t[1]  = u[0] ^ u[3];
    t[2]  = u[0] ^ u[5];
    t[3]  = u[0] ^ u[6];
    t[4]  = u[3] ^ u[5];
    t[5]  = u[4] ^ u[6];
    t[6]  = t[1] ^ t[5];
    t[7]  = u[1] ^ u[2];
    t[8]  = u[7] ^ t[6];
    t[9]  = u[7] ^ t[7];
    t[10] = t[6] ^ t[7];
    t[11] = u[1] ^ u[5];
    t[12] = u[2] ^ u[5];
    t[13] = t[3] ^ t[4];
    t[14] = t[6] ^ t[11];
    t[15] = t[5] ^ t[11];
    t[16] = t[5] ^ t[12];
    t[17] = t[9] ^ t[16];
    t[18] = u[3] ^ u[7];
    t[19] = t[7] ^ t[18];
    t[20] = t[1] ^ t[19];
    t[21] = u[6] ^ u[7];
    t[22] = t[7] ^ t[21];
    t[23] = t[2] ^ t[22];
    t[24] = t[2] ^ t[10];
    t[25] = t[20] ^ t[17];
    t[26] = t[3] ^ t[16];
    t[27] = t[1] ^ t[12];

    // nonlinear middle
    m[1]  = t[13] & t[6];
    m[2]  = t[23] & t[8];
    m[3]  = t[14] ^ m[1];
    m[4]  = t[19] & u[7];
    m[5]  = m[4] ^ m[1];
    m[6]  = t[3] & t[16];
    m[7]  = t[22] & t[9];
    m[8]  = t[26] ^ m[6];
    m[9]  = t[20] & t[17];
    m[10] = m[9] ^ m[6];
    m[11] = t[1] & t[15];
    m[12] = t[4] & t[27];
    m[13] = m[12] ^ m[11];
    m[14] = t[2] & t[10];
    m[15] = m[14] ^ m[11];
    m[16] = m[3] ^ m[2];
    m[17] = m[5] ^ t[24];
    m[18] = m[8] ^ m[7];
    m[19] = m[10] ^ m[15];
    m[20] = m[16] ^ m[13];
    m[21] = m[17] ^ m[15];
    m[22] = m[18] ^ m[13];
    m[23] = m[19] ^ t[25];
    m[24] = m[22] ^ m[23];
    m[25] = m[22] & m[20];
    m[26] = m[21] ^ m[25];
    m[27] = m[20] ^ m[21];
    m[28] = m[23] ^ m[25];
    m[29] = m[28] & m[27];
    m[30] = m[26] & m[24];
    m[31] = m[20] & m[23];
    m[32] = m[27] & m[31];
    m[33] = m[27] ^ m[25];
    m[34] = m[21] & m[22];
    m[35] = m[24] & m[34];
    m[36] = m[24] ^ m[25];
    m[37] = m[21] ^ m[29];
    m[38] = m[32] ^ m[33];
    m[39] = m[23] ^ m[30];
    m[40] = m[35] ^ m[36];
    m[41] = m[38] ^ m[40];
    m[42] = m[37] ^ m[39];
    m[43] = m[37] ^ m[38];
    m[44] = m[39] ^ m[40];
    m[45] = m[42] ^ m[41];
    m[46] = m[44] & t[6];
    m[47] = m[40] & t[8];
    m[48] = m[39] & u[7];
    m[49] = m[43] & t[16];
    m[50] = m[38] & t[9];
    m[51] = m[37] & t[17];
    m[52] = m[42] & t[15];
    m[53] = m[45] & t[27];
    m[54] = m[41] & t[10];
    m[55] = m[44] & t[13];
    m[56] = m[40] & t[23];
    m[57] = m[39] & t[19];
    m[58] = m[43] & t[3];
    m[59] = m[38] & t[22];
    m[60] = m[37] & t[20];
    m[61] = m[42] & t[1];
    m[62] = m[45] & t[4];
    m[63] = m[41] & t[2];

    // bottom linear layer
    l[0]  = m[61] ^ m[62];
    l[1]  = m[50] ^ m[56];
    l[2]  = m[46] ^ m[48];
    l[3]  = m[47] ^ m[55];
    l[4]  = m[54] ^ m[58];
    l[5]  = m[49] ^ m[61];
    l[6]  = m[62] ^ l[5];
    l[7]  = m[46] ^ l[3];
    l[8]  = m[51] ^ m[59];
    l[9]  = m[52] ^ m[53];
    l[10] = m[53] ^ l[4];
    l[11] = m[60] ^ l[2];
    l[12] = m[48] ^ m[51];
    l[13] = m[50] ^ l[0];
    l[14] = m[52] ^ m[61];
    l[15] = m[55] ^ l[1];
    l[16] = m[56] ^ l[0];
    l[17] = m[57] ^ l[1];
    l[18] = m[58] ^ l[8];
    l[19] = m[63] ^ l[4];
    l[20] = l[0] ^ l[1];
    l[21] = l[1] ^ l[7];
    l[22] = l[3] ^ l[12];
    l[23] = l[18] ^ l[2];
    l[24] = l[15] ^ l[9];
    l[25] = l[6] ^ l[10];
    l[26] = l[7] ^ l[9];
    l[27] = l[8] ^ l[10];
    l[28] = l[11] ^ l[14];
    l[29] = l[11] ^ l[17];
    s[0]  = l[6] ^ l[24];
    s[1]  = ~(l[16] ^ l[26]);
    s[2]  = ~(l[19] ^ l[28]);
    s[3]  = l[6] ^ l[21];
    s[4]  = l[20] ^ l[22];
    s[5]  = l[25] ^ l[29];
    s[6]  = ~(l[13] ^ l[27]);
    s[7]  = ~(l[6] ^ l[23]);

    for (int i = 0; i < 8; i++) begin
      y[7-i] = s[i];
    end
    return y;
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

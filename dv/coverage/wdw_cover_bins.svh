`ifndef WDW_COVER_BINS_SVH
`define WDW_COVER_BINS_SVH

// operations that can hold a bank
`define WDW_OP_BINS \
      bins modexp = {OP_MODEXP}; \
      bins rsa_pub = {OP_RSA_PUB}; \
      bins rsa_sign = {OP_RSA_SIGN}; \
      bins ecdsa_sign = {OP_ECDSA_SIGN}; \
      bins ecdsa_verify = {OP_ECDSA_VERIFY}; \
      bins ecdh = {OP_ECDH}; \
      bins x25519 = {OP_X25519}; \
      bins key_setup = {OP_KEY_SETUP};

`define WDW_CLASS_BINS \
      bins c256 = {CLS_256}; \
      bins c384 = {CLS_384}; \
      bins c1024 = {CLS_1024}; \
      bins c1536 = {CLS_1536}; \
      bins c2048 = {CLS_2048}; \
      bins c3072 = {CLS_3072}; \
      bins c4096 = {CLS_4096};

`endif

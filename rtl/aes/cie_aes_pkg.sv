// AES-256 types, tables and helpers

package cie_aes_pkg;

  localparam int unsigned AES_BLOCK_W = 128;
  localparam int unsigned AES_KEY_W = 256;
  localparam int unsigned AES_WORD_W = 32;
  localparam int unsigned AES_STAGES = 7;

  // Waive unused constants while the build tops do not instantiate the
  // pipeline.
  /* verilator lint_off UNUSEDPARAM */

  // issue register plus one register per stage
  localparam int unsigned AES_LATENCY = AES_STAGES + 1;

  // byte 0 of a block or key sits in the top bits, as in FIPS 197 byte order
  typedef logic [AES_BLOCK_W-1:0] aes_block_t;
  typedef logic [AES_KEY_W-1:0] aes_key_t;
  typedef logic [AES_WORD_W-1:0] aes_word_t;
  typedef logic [7:0] aes_byte_t;

  // row i holds the input bits that output bit i of a column map XORs
  typedef logic [AES_WORD_W-1:0][AES_WORD_W-1:0] aes_column_matrix_t;

  typedef enum logic [1:0] {
    COLUMN_ENCRYPT_MIDDLE,
    COLUMN_ENCRYPT_LAST,
    COLUMN_DECRYPT_MIDDLE
  } aes_column_map_e;

  // Rounds carry the field-inverse input, so the affine constant of each byte
  // (63 for encryption, 05 for decryption) is added with the round key.
  localparam aes_block_t ENCRYPT_KEY_OFFSET = {16{8'h63}};
  localparam aes_block_t DECRYPT_KEY_OFFSET = {16{8'h05}};

  /* verilator lint_on UNUSEDPARAM */

  function automatic aes_byte_t sbox_forward(aes_byte_t value);
    aes_byte_t result;
    unique case (value)
      8'h00: result = 8'h63;
      8'h01: result = 8'h7c;
      8'h02: result = 8'h77;
      8'h03: result = 8'h7b;
      8'h04: result = 8'hf2;
      8'h05: result = 8'h6b;
      8'h06: result = 8'h6f;
      8'h07: result = 8'hc5;
      8'h08: result = 8'h30;
      8'h09: result = 8'h01;
      8'h0a: result = 8'h67;
      8'h0b: result = 8'h2b;
      8'h0c: result = 8'hfe;
      8'h0d: result = 8'hd7;
      8'h0e: result = 8'hab;
      8'h0f: result = 8'h76;
      8'h10: result = 8'hca;
      8'h11: result = 8'h82;
      8'h12: result = 8'hc9;
      8'h13: result = 8'h7d;
      8'h14: result = 8'hfa;
      8'h15: result = 8'h59;
      8'h16: result = 8'h47;
      8'h17: result = 8'hf0;
      8'h18: result = 8'had;
      8'h19: result = 8'hd4;
      8'h1a: result = 8'ha2;
      8'h1b: result = 8'haf;
      8'h1c: result = 8'h9c;
      8'h1d: result = 8'ha4;
      8'h1e: result = 8'h72;
      8'h1f: result = 8'hc0;
      8'h20: result = 8'hb7;
      8'h21: result = 8'hfd;
      8'h22: result = 8'h93;
      8'h23: result = 8'h26;
      8'h24: result = 8'h36;
      8'h25: result = 8'h3f;
      8'h26: result = 8'hf7;
      8'h27: result = 8'hcc;
      8'h28: result = 8'h34;
      8'h29: result = 8'ha5;
      8'h2a: result = 8'he5;
      8'h2b: result = 8'hf1;
      8'h2c: result = 8'h71;
      8'h2d: result = 8'hd8;
      8'h2e: result = 8'h31;
      8'h2f: result = 8'h15;
      8'h30: result = 8'h04;
      8'h31: result = 8'hc7;
      8'h32: result = 8'h23;
      8'h33: result = 8'hc3;
      8'h34: result = 8'h18;
      8'h35: result = 8'h96;
      8'h36: result = 8'h05;
      8'h37: result = 8'h9a;
      8'h38: result = 8'h07;
      8'h39: result = 8'h12;
      8'h3a: result = 8'h80;
      8'h3b: result = 8'he2;
      8'h3c: result = 8'heb;
      8'h3d: result = 8'h27;
      8'h3e: result = 8'hb2;
      8'h3f: result = 8'h75;
      8'h40: result = 8'h09;
      8'h41: result = 8'h83;
      8'h42: result = 8'h2c;
      8'h43: result = 8'h1a;
      8'h44: result = 8'h1b;
      8'h45: result = 8'h6e;
      8'h46: result = 8'h5a;
      8'h47: result = 8'ha0;
      8'h48: result = 8'h52;
      8'h49: result = 8'h3b;
      8'h4a: result = 8'hd6;
      8'h4b: result = 8'hb3;
      8'h4c: result = 8'h29;
      8'h4d: result = 8'he3;
      8'h4e: result = 8'h2f;
      8'h4f: result = 8'h84;
      8'h50: result = 8'h53;
      8'h51: result = 8'hd1;
      8'h52: result = 8'h00;
      8'h53: result = 8'hed;
      8'h54: result = 8'h20;
      8'h55: result = 8'hfc;
      8'h56: result = 8'hb1;
      8'h57: result = 8'h5b;
      8'h58: result = 8'h6a;
      8'h59: result = 8'hcb;
      8'h5a: result = 8'hbe;
      8'h5b: result = 8'h39;
      8'h5c: result = 8'h4a;
      8'h5d: result = 8'h4c;
      8'h5e: result = 8'h58;
      8'h5f: result = 8'hcf;
      8'h60: result = 8'hd0;
      8'h61: result = 8'hef;
      8'h62: result = 8'haa;
      8'h63: result = 8'hfb;
      8'h64: result = 8'h43;
      8'h65: result = 8'h4d;
      8'h66: result = 8'h33;
      8'h67: result = 8'h85;
      8'h68: result = 8'h45;
      8'h69: result = 8'hf9;
      8'h6a: result = 8'h02;
      8'h6b: result = 8'h7f;
      8'h6c: result = 8'h50;
      8'h6d: result = 8'h3c;
      8'h6e: result = 8'h9f;
      8'h6f: result = 8'ha8;
      8'h70: result = 8'h51;
      8'h71: result = 8'ha3;
      8'h72: result = 8'h40;
      8'h73: result = 8'h8f;
      8'h74: result = 8'h92;
      8'h75: result = 8'h9d;
      8'h76: result = 8'h38;
      8'h77: result = 8'hf5;
      8'h78: result = 8'hbc;
      8'h79: result = 8'hb6;
      8'h7a: result = 8'hda;
      8'h7b: result = 8'h21;
      8'h7c: result = 8'h10;
      8'h7d: result = 8'hff;
      8'h7e: result = 8'hf3;
      8'h7f: result = 8'hd2;
      8'h80: result = 8'hcd;
      8'h81: result = 8'h0c;
      8'h82: result = 8'h13;
      8'h83: result = 8'hec;
      8'h84: result = 8'h5f;
      8'h85: result = 8'h97;
      8'h86: result = 8'h44;
      8'h87: result = 8'h17;
      8'h88: result = 8'hc4;
      8'h89: result = 8'ha7;
      8'h8a: result = 8'h7e;
      8'h8b: result = 8'h3d;
      8'h8c: result = 8'h64;
      8'h8d: result = 8'h5d;
      8'h8e: result = 8'h19;
      8'h8f: result = 8'h73;
      8'h90: result = 8'h60;
      8'h91: result = 8'h81;
      8'h92: result = 8'h4f;
      8'h93: result = 8'hdc;
      8'h94: result = 8'h22;
      8'h95: result = 8'h2a;
      8'h96: result = 8'h90;
      8'h97: result = 8'h88;
      8'h98: result = 8'h46;
      8'h99: result = 8'hee;
      8'h9a: result = 8'hb8;
      8'h9b: result = 8'h14;
      8'h9c: result = 8'hde;
      8'h9d: result = 8'h5e;
      8'h9e: result = 8'h0b;
      8'h9f: result = 8'hdb;
      8'ha0: result = 8'he0;
      8'ha1: result = 8'h32;
      8'ha2: result = 8'h3a;
      8'ha3: result = 8'h0a;
      8'ha4: result = 8'h49;
      8'ha5: result = 8'h06;
      8'ha6: result = 8'h24;
      8'ha7: result = 8'h5c;
      8'ha8: result = 8'hc2;
      8'ha9: result = 8'hd3;
      8'haa: result = 8'hac;
      8'hab: result = 8'h62;
      8'hac: result = 8'h91;
      8'had: result = 8'h95;
      8'hae: result = 8'he4;
      8'haf: result = 8'h79;
      8'hb0: result = 8'he7;
      8'hb1: result = 8'hc8;
      8'hb2: result = 8'h37;
      8'hb3: result = 8'h6d;
      8'hb4: result = 8'h8d;
      8'hb5: result = 8'hd5;
      8'hb6: result = 8'h4e;
      8'hb7: result = 8'ha9;
      8'hb8: result = 8'h6c;
      8'hb9: result = 8'h56;
      8'hba: result = 8'hf4;
      8'hbb: result = 8'hea;
      8'hbc: result = 8'h65;
      8'hbd: result = 8'h7a;
      8'hbe: result = 8'hae;
      8'hbf: result = 8'h08;
      8'hc0: result = 8'hba;
      8'hc1: result = 8'h78;
      8'hc2: result = 8'h25;
      8'hc3: result = 8'h2e;
      8'hc4: result = 8'h1c;
      8'hc5: result = 8'ha6;
      8'hc6: result = 8'hb4;
      8'hc7: result = 8'hc6;
      8'hc8: result = 8'he8;
      8'hc9: result = 8'hdd;
      8'hca: result = 8'h74;
      8'hcb: result = 8'h1f;
      8'hcc: result = 8'h4b;
      8'hcd: result = 8'hbd;
      8'hce: result = 8'h8b;
      8'hcf: result = 8'h8a;
      8'hd0: result = 8'h70;
      8'hd1: result = 8'h3e;
      8'hd2: result = 8'hb5;
      8'hd3: result = 8'h66;
      8'hd4: result = 8'h48;
      8'hd5: result = 8'h03;
      8'hd6: result = 8'hf6;
      8'hd7: result = 8'h0e;
      8'hd8: result = 8'h61;
      8'hd9: result = 8'h35;
      8'hda: result = 8'h57;
      8'hdb: result = 8'hb9;
      8'hdc: result = 8'h86;
      8'hdd: result = 8'hc1;
      8'hde: result = 8'h1d;
      8'hdf: result = 8'h9e;
      8'he0: result = 8'he1;
      8'he1: result = 8'hf8;
      8'he2: result = 8'h98;
      8'he3: result = 8'h11;
      8'he4: result = 8'h69;
      8'he5: result = 8'hd9;
      8'he6: result = 8'h8e;
      8'he7: result = 8'h94;
      8'he8: result = 8'h9b;
      8'he9: result = 8'h1e;
      8'hea: result = 8'h87;
      8'heb: result = 8'he9;
      8'hec: result = 8'hce;
      8'hed: result = 8'h55;
      8'hee: result = 8'h28;
      8'hef: result = 8'hdf;
      8'hf0: result = 8'h8c;
      8'hf1: result = 8'ha1;
      8'hf2: result = 8'h89;
      8'hf3: result = 8'h0d;
      8'hf4: result = 8'hbf;
      8'hf5: result = 8'he6;
      8'hf6: result = 8'h42;
      8'hf7: result = 8'h68;
      8'hf8: result = 8'h41;
      8'hf9: result = 8'h99;
      8'hfa: result = 8'h2d;
      8'hfb: result = 8'h0f;
      8'hfc: result = 8'hb0;
      8'hfd: result = 8'h54;
      8'hfe: result = 8'hbb;
      8'hff: result = 8'h16;
    endcase
    return result;
  endfunction

  // multiplicative inverse in GF(2^8), zero maps to zero
  function automatic aes_byte_t field_inverse(aes_byte_t value);
    aes_byte_t result;
    unique case (value)
      8'h00: result = 8'h00;
      8'h01: result = 8'h01;
      8'h02: result = 8'h8d;
      8'h03: result = 8'hf6;
      8'h04: result = 8'hcb;
      8'h05: result = 8'h52;
      8'h06: result = 8'h7b;
      8'h07: result = 8'hd1;
      8'h08: result = 8'he8;
      8'h09: result = 8'h4f;
      8'h0a: result = 8'h29;
      8'h0b: result = 8'hc0;
      8'h0c: result = 8'hb0;
      8'h0d: result = 8'he1;
      8'h0e: result = 8'he5;
      8'h0f: result = 8'hc7;
      8'h10: result = 8'h74;
      8'h11: result = 8'hb4;
      8'h12: result = 8'haa;
      8'h13: result = 8'h4b;
      8'h14: result = 8'h99;
      8'h15: result = 8'h2b;
      8'h16: result = 8'h60;
      8'h17: result = 8'h5f;
      8'h18: result = 8'h58;
      8'h19: result = 8'h3f;
      8'h1a: result = 8'hfd;
      8'h1b: result = 8'hcc;
      8'h1c: result = 8'hff;
      8'h1d: result = 8'h40;
      8'h1e: result = 8'hee;
      8'h1f: result = 8'hb2;
      8'h20: result = 8'h3a;
      8'h21: result = 8'h6e;
      8'h22: result = 8'h5a;
      8'h23: result = 8'hf1;
      8'h24: result = 8'h55;
      8'h25: result = 8'h4d;
      8'h26: result = 8'ha8;
      8'h27: result = 8'hc9;
      8'h28: result = 8'hc1;
      8'h29: result = 8'h0a;
      8'h2a: result = 8'h98;
      8'h2b: result = 8'h15;
      8'h2c: result = 8'h30;
      8'h2d: result = 8'h44;
      8'h2e: result = 8'ha2;
      8'h2f: result = 8'hc2;
      8'h30: result = 8'h2c;
      8'h31: result = 8'h45;
      8'h32: result = 8'h92;
      8'h33: result = 8'h6c;
      8'h34: result = 8'hf3;
      8'h35: result = 8'h39;
      8'h36: result = 8'h66;
      8'h37: result = 8'h42;
      8'h38: result = 8'hf2;
      8'h39: result = 8'h35;
      8'h3a: result = 8'h20;
      8'h3b: result = 8'h6f;
      8'h3c: result = 8'h77;
      8'h3d: result = 8'hbb;
      8'h3e: result = 8'h59;
      8'h3f: result = 8'h19;
      8'h40: result = 8'h1d;
      8'h41: result = 8'hfe;
      8'h42: result = 8'h37;
      8'h43: result = 8'h67;
      8'h44: result = 8'h2d;
      8'h45: result = 8'h31;
      8'h46: result = 8'hf5;
      8'h47: result = 8'h69;
      8'h48: result = 8'ha7;
      8'h49: result = 8'h64;
      8'h4a: result = 8'hab;
      8'h4b: result = 8'h13;
      8'h4c: result = 8'h54;
      8'h4d: result = 8'h25;
      8'h4e: result = 8'he9;
      8'h4f: result = 8'h09;
      8'h50: result = 8'hed;
      8'h51: result = 8'h5c;
      8'h52: result = 8'h05;
      8'h53: result = 8'hca;
      8'h54: result = 8'h4c;
      8'h55: result = 8'h24;
      8'h56: result = 8'h87;
      8'h57: result = 8'hbf;
      8'h58: result = 8'h18;
      8'h59: result = 8'h3e;
      8'h5a: result = 8'h22;
      8'h5b: result = 8'hf0;
      8'h5c: result = 8'h51;
      8'h5d: result = 8'hec;
      8'h5e: result = 8'h61;
      8'h5f: result = 8'h17;
      8'h60: result = 8'h16;
      8'h61: result = 8'h5e;
      8'h62: result = 8'haf;
      8'h63: result = 8'hd3;
      8'h64: result = 8'h49;
      8'h65: result = 8'ha6;
      8'h66: result = 8'h36;
      8'h67: result = 8'h43;
      8'h68: result = 8'hf4;
      8'h69: result = 8'h47;
      8'h6a: result = 8'h91;
      8'h6b: result = 8'hdf;
      8'h6c: result = 8'h33;
      8'h6d: result = 8'h93;
      8'h6e: result = 8'h21;
      8'h6f: result = 8'h3b;
      8'h70: result = 8'h79;
      8'h71: result = 8'hb7;
      8'h72: result = 8'h97;
      8'h73: result = 8'h85;
      8'h74: result = 8'h10;
      8'h75: result = 8'hb5;
      8'h76: result = 8'hba;
      8'h77: result = 8'h3c;
      8'h78: result = 8'hb6;
      8'h79: result = 8'h70;
      8'h7a: result = 8'hd0;
      8'h7b: result = 8'h06;
      8'h7c: result = 8'ha1;
      8'h7d: result = 8'hfa;
      8'h7e: result = 8'h81;
      8'h7f: result = 8'h82;
      8'h80: result = 8'h83;
      8'h81: result = 8'h7e;
      8'h82: result = 8'h7f;
      8'h83: result = 8'h80;
      8'h84: result = 8'h96;
      8'h85: result = 8'h73;
      8'h86: result = 8'hbe;
      8'h87: result = 8'h56;
      8'h88: result = 8'h9b;
      8'h89: result = 8'h9e;
      8'h8a: result = 8'h95;
      8'h8b: result = 8'hd9;
      8'h8c: result = 8'hf7;
      8'h8d: result = 8'h02;
      8'h8e: result = 8'hb9;
      8'h8f: result = 8'ha4;
      8'h90: result = 8'hde;
      8'h91: result = 8'h6a;
      8'h92: result = 8'h32;
      8'h93: result = 8'h6d;
      8'h94: result = 8'hd8;
      8'h95: result = 8'h8a;
      8'h96: result = 8'h84;
      8'h97: result = 8'h72;
      8'h98: result = 8'h2a;
      8'h99: result = 8'h14;
      8'h9a: result = 8'h9f;
      8'h9b: result = 8'h88;
      8'h9c: result = 8'hf9;
      8'h9d: result = 8'hdc;
      8'h9e: result = 8'h89;
      8'h9f: result = 8'h9a;
      8'ha0: result = 8'hfb;
      8'ha1: result = 8'h7c;
      8'ha2: result = 8'h2e;
      8'ha3: result = 8'hc3;
      8'ha4: result = 8'h8f;
      8'ha5: result = 8'hb8;
      8'ha6: result = 8'h65;
      8'ha7: result = 8'h48;
      8'ha8: result = 8'h26;
      8'ha9: result = 8'hc8;
      8'haa: result = 8'h12;
      8'hab: result = 8'h4a;
      8'hac: result = 8'hce;
      8'had: result = 8'he7;
      8'hae: result = 8'hd2;
      8'haf: result = 8'h62;
      8'hb0: result = 8'h0c;
      8'hb1: result = 8'he0;
      8'hb2: result = 8'h1f;
      8'hb3: result = 8'hef;
      8'hb4: result = 8'h11;
      8'hb5: result = 8'h75;
      8'hb6: result = 8'h78;
      8'hb7: result = 8'h71;
      8'hb8: result = 8'ha5;
      8'hb9: result = 8'h8e;
      8'hba: result = 8'h76;
      8'hbb: result = 8'h3d;
      8'hbc: result = 8'hbd;
      8'hbd: result = 8'hbc;
      8'hbe: result = 8'h86;
      8'hbf: result = 8'h57;
      8'hc0: result = 8'h0b;
      8'hc1: result = 8'h28;
      8'hc2: result = 8'h2f;
      8'hc3: result = 8'ha3;
      8'hc4: result = 8'hda;
      8'hc5: result = 8'hd4;
      8'hc6: result = 8'he4;
      8'hc7: result = 8'h0f;
      8'hc8: result = 8'ha9;
      8'hc9: result = 8'h27;
      8'hca: result = 8'h53;
      8'hcb: result = 8'h04;
      8'hcc: result = 8'h1b;
      8'hcd: result = 8'hfc;
      8'hce: result = 8'hac;
      8'hcf: result = 8'he6;
      8'hd0: result = 8'h7a;
      8'hd1: result = 8'h07;
      8'hd2: result = 8'hae;
      8'hd3: result = 8'h63;
      8'hd4: result = 8'hc5;
      8'hd5: result = 8'hdb;
      8'hd6: result = 8'he2;
      8'hd7: result = 8'hea;
      8'hd8: result = 8'h94;
      8'hd9: result = 8'h8b;
      8'hda: result = 8'hc4;
      8'hdb: result = 8'hd5;
      8'hdc: result = 8'h9d;
      8'hdd: result = 8'hf8;
      8'hde: result = 8'h90;
      8'hdf: result = 8'h6b;
      8'he0: result = 8'hb1;
      8'he1: result = 8'h0d;
      8'he2: result = 8'hd6;
      8'he3: result = 8'heb;
      8'he4: result = 8'hc6;
      8'he5: result = 8'h0e;
      8'he6: result = 8'hcf;
      8'he7: result = 8'had;
      8'he8: result = 8'h08;
      8'he9: result = 8'h4e;
      8'hea: result = 8'hd7;
      8'heb: result = 8'he3;
      8'hec: result = 8'h5d;
      8'hed: result = 8'h50;
      8'hee: result = 8'h1e;
      8'hef: result = 8'hb3;
      8'hf0: result = 8'h5b;
      8'hf1: result = 8'h23;
      8'hf2: result = 8'h38;
      8'hf3: result = 8'h34;
      8'hf4: result = 8'h68;
      8'hf5: result = 8'h46;
      8'hf6: result = 8'h03;
      8'hf7: result = 8'h8c;
      8'hf8: result = 8'hdd;
      8'hf9: result = 8'h9c;
      8'hfa: result = 8'h7d;
      8'hfb: result = 8'ha0;
      8'hfc: result = 8'hcd;
      8'hfd: result = 8'h1a;
      8'hfe: result = 8'h41;
      8'hff: result = 8'h1c;
    endcase
    return result;
  endfunction

  // linear parts of the S-box affine map and of its inverse
  function automatic aes_byte_t affine_forward(aes_byte_t value);
    aes_byte_t result;
    for (int unsigned i = 0; i < 8; i++) begin
      result[i] = value[i] ^ value[(i+4)%8] ^ value[(i+5)%8] ^ value[(i+6)%8] ^ value[(i+7)%8];
    end
    return result;
  endfunction

  function automatic aes_byte_t affine_inverse(aes_byte_t value);
    aes_byte_t result;
    for (int unsigned i = 0; i < 8; i++) begin
      result[i] = value[(i+2)%8] ^ value[(i+5)%8] ^ value[(i+7)%8];
    end
    return result;
  endfunction

  // multiply by x, x^2 and x^3 in GF(2^8)
  function automatic aes_byte_t times2(aes_byte_t value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  function automatic aes_byte_t times4(aes_byte_t value);
    return times2(times2(value));
  endfunction

  function automatic aes_byte_t times8(aes_byte_t value);
    return times2(times4(value));
  endfunction

  function automatic aes_byte_t block_byte(aes_block_t block, int unsigned index);
    return block[AES_BLOCK_W-1-8*index-:8];
  endfunction

  function automatic aes_word_t block_column(aes_block_t block, int unsigned index);
    return block[AES_BLOCK_W-1-AES_WORD_W*index-:AES_WORD_W];
  endfunction

  function automatic aes_word_t key_word(aes_key_t key, int unsigned index);
    return key[AES_KEY_W-1-AES_WORD_W*index-:AES_WORD_W];
  endfunction

  // ShiftRows source of each output byte, row r of column c at index 4c+r
  function automatic int unsigned shift_rows_source(int unsigned index);
    return 4 * (((index / 4) + (index % 4)) % 4) + (index % 4);
  endfunction

  function automatic int unsigned inv_shift_rows_source(int unsigned index);
    return 4 * (((index / 4) + 4 - (index % 4)) % 4) + (index % 4);
  endfunction

  function automatic aes_word_t mix_column(aes_word_t column);
    aes_byte_t a0, a1, a2, a3;
    {a0, a1, a2, a3} = column;
    return {
      times2(a0 ^ a1) ^ a1 ^ a2 ^ a3,
      times2(a1 ^ a2) ^ a2 ^ a3 ^ a0,
      times2(a2 ^ a3) ^ a3 ^ a0 ^ a1,
      times2(a3 ^ a0) ^ a0 ^ a1 ^ a2
    };
  endfunction

  function automatic aes_word_t inv_mix_column(aes_word_t column);
    aes_byte_t a0, a1, a2, a3;
    aes_byte_t all8, even4, odd4;
    {a0, a1, a2, a3} = column;
    all8 = times8(a0 ^ a1 ^ a2 ^ a3);
    even4 = times4(a0 ^ a2);
    odd4 = times4(a1 ^ a3);
    return {
      all8 ^ even4 ^ times2(a0 ^ a1) ^ a1 ^ a2 ^ a3,
      all8 ^ odd4 ^ times2(a1 ^ a2) ^ a0 ^ a2 ^ a3,
      all8 ^ even4 ^ times2(a2 ^ a3) ^ a0 ^ a1 ^ a3,
      all8 ^ odd4 ^ times2(a3 ^ a0) ^ a0 ^ a1 ^ a2
    };
  endfunction

  // Linear layer that follows the field inverse in each round. Encryption
  // applies the affine map and then MixColumns. Decryption applies
  // InvMixColumns and then the inverse affine map of the next round's S-box.
  function automatic aes_word_t column_map(aes_column_map_e kind, aes_word_t column);
    aes_word_t result;
    unique case (kind)
      COLUMN_ENCRYPT_MIDDLE: begin
        result = mix_column(
            {
              affine_forward(column[31:24]),
              affine_forward(column[23:16]),
              affine_forward(column[15:8]),
              affine_forward(column[7:0])
            }
        );
      end
      COLUMN_ENCRYPT_LAST: begin
        result = {
          affine_forward(column[31:24]),
          affine_forward(column[23:16]),
          affine_forward(column[15:8]),
          affine_forward(column[7:0])
        };
      end
      default: begin
        result = inv_mix_column(column);
        result = {
          affine_inverse(result[31:24]),
          affine_inverse(result[23:16]),
          affine_inverse(result[15:8]),
          affine_inverse(result[7:0])
        };
      end
    endcase
    return result;
  endfunction

  // Evaluate a column map on unit vectors at elaboration, so that each
  // output bit becomes one flat XOR of the input bits it depends on.
  function automatic aes_column_matrix_t column_matrix(aes_column_map_e kind);
    aes_column_matrix_t matrix;
    aes_word_t image;
    for (int unsigned j = 0; j < AES_WORD_W; j++) begin
      image = column_map(kind, AES_WORD_W'(1) << j);
      for (int unsigned i = 0; i < AES_WORD_W; i++) begin
        matrix[i][j] = image[i];
      end
    end
    return matrix;
  endfunction

  function automatic aes_word_t apply_column_matrix(aes_column_matrix_t matrix, aes_word_t column);
    aes_word_t result;
    for (int unsigned i = 0; i < AES_WORD_W; i++) begin
      result[i] = ^(column & matrix[i]);
    end
    return result;
  endfunction

  function automatic aes_block_t apply_block_matrix(aes_column_matrix_t matrix, aes_block_t block);
    aes_block_t result;
    for (int unsigned c = 0; c < 4; c++) begin
      result[AES_BLOCK_W-1-AES_WORD_W*c-:AES_WORD_W] =
          apply_column_matrix(matrix, block_column(block, c));
    end
    return result;
  endfunction

  function automatic aes_block_t affine_inverse_block(aes_block_t block);
    aes_block_t result;
    for (int unsigned i = 0; i < 16; i++) begin
      result[AES_BLOCK_W-1-8*i-:8] = affine_inverse(block_byte(block, i));
    end
    return result;
  endfunction

  function automatic aes_word_t sub_word(aes_word_t word);
    return {
      sbox_forward(word[31:24]),
      sbox_forward(word[23:16]),
      sbox_forward(word[15:8]),
      sbox_forward(word[7:0])
    };
  endfunction

  function automatic aes_word_t rot_word(aes_word_t word);
    return {word[23:0], word[31:24]};
  endfunction

  // round constant used when key word 8*step is produced, step 1 to 7
  function automatic aes_word_t round_constant(int unsigned step);
    return {8'h01 << (step - 1), 24'h000000};
  endfunction

  // First round key past an eight-word window of the expanded key
  function automatic aes_block_t key_forward_next(aes_key_t window, int unsigned step);
    aes_word_t next[4];
    next[0] = key_word(window, 0) ^ sub_word(rot_word(key_word(window, 7))) ^ round_constant(step);
    for (int unsigned i = 1; i < 4; i++) begin
      next[i] = key_word(window, i) ^ next[i-1];
    end
    return {next[0], next[1], next[2], next[3]};
  endfunction

  // Advance an eight-word window of the expanded key by eight words.
  function automatic aes_key_t key_forward(aes_key_t window, int unsigned step);
    aes_word_t next[8];
    {next[0], next[1], next[2], next[3]} = key_forward_next(window, step);
    next[4] = key_word(window, 4) ^ sub_word(next[3]);
    for (int unsigned i = 5; i < 8; i++) begin
      next[i] = key_word(window, i) ^ next[i-1];
    end
    return {next[0], next[1], next[2], next[3], next[4], next[5], next[6], next[7]};
  endfunction

  // Round keys 13 and 14 of a cipher key, the key a decrypt op carries.
  function automatic aes_key_t final_key_pair(aes_key_t key);
    aes_key_t window;
    window = key;
    for (int unsigned step = 1; step < AES_STAGES; step++) begin
      window = key_forward(window, step);
    end
    return {window[AES_BLOCK_W-1:0], key_forward_next(window, AES_STAGES)};
  endfunction

endpackage

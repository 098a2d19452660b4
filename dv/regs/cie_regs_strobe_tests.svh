// Partial-strobe register writes

// Only the bytes whose PSTRB bit is set change, and a refusal rule looks at
// the value the register would hold after the write.
task automatic partial_strobes();
  $display("[regs] partial strobes on RW registers");

  // merge bytes into KEY_WAIT_LIMIT
  reg_write(REG_KEY_WAIT_LIMIT, 32'h1122_3344);
  reg_write(REG_KEY_WAIT_LIMIT, 32'hAABB_CCDD, 1'b0, 4'b0101);
  reg_expect(REG_KEY_WAIT_LIMIT, 32'h11BB_33DD);
  reg_write(REG_KEY_WAIT_LIMIT, 32'h5500_0000, 1'b0, 4'b1000);
  reg_expect(REG_KEY_WAIT_LIMIT, 32'h55BB_33DD);

  // refuse a byte write that leaves zero, accept one that does not
  reg_write(REG_KEY_WAIT_LIMIT, 32'h0000_00FF);
  reg_write(REG_KEY_WAIT_LIMIT, 32'h0000_0000, 1'b1, 4'b0001);
  reg_expect(REG_KEY_WAIT_LIMIT, 32'h0000_00FF);
  reg_write(REG_KEY_WAIT_LIMIT, 32'h0000_0000, 1'b0, 4'b0010);
  reg_expect(REG_KEY_WAIT_LIMIT, 32'h0000_00FF);

  // merge bytes into RESEED_INTERVAL
  reg_write(REG_RESEED_INTERVAL, 32'h0102_0304);
  reg_write(REG_RESEED_INTERVAL, 32'hF0E0_D0C0, 1'b0, 4'b1010);
  reg_expect(REG_RESEED_INTERVAL, 32'hF002_D004);
endtask

package tb_enc_pkg;

  function automatic logic [31:0] cmp(int cls, int blk, int op, int rd, int rs1, int rs2, int sz);
    return {1'b1, 3'(cls), 2'(blk), 6'(op), 6'(rd), 6'(rs1), 6'(rs2), 2'(sz)};
  endfunction

  function automatic logic [31:0] movi(int blk, int rd, int imm);
    return {1'b1, 3'd1, 2'(blk), 6'h35, 6'(rd), 12'(imm), 2'd0};
  endfunction

  function automatic logic [31:0] agu_i(int u, int op, int rd, int rs1, int imm);
    return {1'b1, 3'd4, 1'(u), 5'(op), 5'(rd), 5'(rs1), 1'b1, 11'(imm)};
  endfunction

  function automatic logic [31:0] mem(int p, int st, int n, int route, int rg, int ptr, int mode,
                                      int imm);
    return {1'b1, 3'd5, 1'(p), 1'(st), 2'(n), 3'(route), 1'b0, 6'(rg), 5'(ptr), 3'(mode), 6'(imm)};
  endfunction

  function automatic logic [31:0] seq(int op, int payload);
    return {1'b1, 3'd0, 4'(op), 24'(payload)};
  endfunction

  function automatic logic [31:0] mts(int sysreg, int jreg);
    return seq(8, (sysreg << 16) | jreg);
  endfunction

  function automatic logic [31:0] mfs(int jreg, int sysreg);
    return seq(9, (sysreg << 16) | jreg);
  endfunction

  function automatic logic [31:0] not_last(logic [31:0] w);
    return {1'b0, w[30:0]};
  endfunction

endpackage

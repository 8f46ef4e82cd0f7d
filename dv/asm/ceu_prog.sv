// Program builder

class ceu_prog;

  logic [ 31:0] base;
  logic [127:0] words[$];

  function new(logic [31:0] base = 0);
    this.base = base;
  endfunction

  function logic [31:0] here();
    return base + 16 * words.size();
  endfunction

  function int add(logic [127:0] word);
    words.push_back(word);
    return words.size() - 1;
  endfunction

  function void set_target(int index, logic [31:0] target);
    words[index][`CEU_I_TARGET] = target;
  endfunction

  // Encoders
  static function logic [127:0] alu(logic [7:0] op, int dst, int src0, int src1 = 0, int src2 = 0,
                                    logic [3:0] func = 0);
    logic [127:0] word = '0;
    word[`CEU_I_OP]   = op;
    word[`CEU_I_DST]  = dst;
    word[`CEU_I_SRC0] = src0;
    word[`CEU_I_SRC1] = src1;
    word[`CEU_I_SRC2] = src2;
    word[`CEU_I_FUNC] = func;
    return word;
  endfunction

  static function logic [127:0] alu_imm(logic [7:0] op, int dst, int src0, logic [31:0] imm,
                                        int src2 = 0, logic [3:0] func = 0);
    logic [127:0] word = alu(op, dst, src0, 0, src2, func);
    word[`CEU_I_IMMEN] = 1;
    word[`CEU_I_IMM]   = imm;
    return word;
  endfunction

  static function logic [127:0] compare(logic [7:0] op, int preg, int src0, int src1,
                                        logic [3:0] func);
    logic [127:0] word = alu(op, 0, src0, src1, 0, func);
    word[`CEU_I_PREG] = preg;
    return word;
  endfunction

  static function logic [127:0] compare_imm(logic [7:0] op, int preg, int src0, logic [31:0] imm,
                                            logic [3:0] func);
    logic [127:0] word = compare(op, preg, src0, 0, func);
    word[`CEU_I_IMMEN] = 1;
    word[`CEU_I_IMM]   = imm;
    return word;
  endfunction

  static function logic [127:0] mov_imm(int dst, logic [31:0] imm);
    return alu_imm(`CEU_OP_MOV, dst, 0, imm);
  endfunction

  static function logic [127:0] s2r(int dst, logic [3:0] selector);
    return alu(`CEU_OP_S2R, dst, 0, 0, 0, selector);
  endfunction

  static function logic [127:0] ctrl(logic [7:0] op, logic [31:0] target = 0);
    logic [127:0] word = '0;
    word[`CEU_I_OP] = op;
    word[`CEU_I_TARGET] = target;
    return word;
  endfunction

  // Memory: address src0 + offset, size and space fields, atomic operation in func
  static function logic [127:0] ld(int dst, int src0, logic [31:0] offset, logic [2:0] size,
                                   bit slm = 0);
    logic [127:0] word = alu(`CEU_OP_LD, dst, src0);
    word[`CEU_I_IMM]   = offset;
    word[`CEU_I_SIZE]  = size;
    word[`CEU_I_SPACE] = slm;
    return word;
  endfunction

  static function logic [127:0] st(int src0, logic [31:0] offset, int data, logic [2:0] size,
                                   bit slm = 0);
    logic [127:0] word = alu(`CEU_OP_ST, 0, src0, data);
    word[`CEU_I_IMM]   = offset;
    word[`CEU_I_SIZE]  = size;
    word[`CEU_I_SPACE] = slm;
    return word;
  endfunction

  static function logic [127:0] atom(logic [3:0] func, int dst, int src0, logic [31:0] offset,
                                     int src1, int src2 = 0, bit slm = 0);
    logic [127:0] word = alu(`CEU_OP_ATOM, dst, src0, src1, src2, func);
    word[`CEU_I_IMM]   = offset;
    word[`CEU_I_SIZE]  = `CEU_SIZE_B32;
    word[`CEU_I_SPACE] = slm;
    return word;
  endfunction

  static function logic [127:0] guarded(logic [127:0] word, int pred, bit negate);
    word[`CEU_I_GEN]   = 1;
    word[`CEU_I_GPRED] = pred;
    word[`CEU_I_GNEG]  = negate;
    return word;
  endfunction

  static function logic [127:0] modifiers(logic [127:0] word, logic [2:0] neg, logic [2:0] abs);
    word[`CEU_I_NEG] = neg;
    word[`CEU_I_ABS] = abs;
    return word;
  endfunction

  // Load a $readmemh file produced by the assembler
  function void load_hex(string path);
    int fd;
    string line;
    logic [127:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open program %s", path);
    end
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 32) continue;
      if ($sscanf(line, "%h", word) == 1) words.push_back(word);
    end
    $fclose(fd);
  endfunction

endclass

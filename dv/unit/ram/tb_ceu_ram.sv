// RAM wrapper unit test

module tb_ceu_ram;

  localparam int Cycles = 20000;

  // Wide single port: 128 x 128 in 64-bit slices
  localparam int WideDepth = 128;
  localparam int WideWidth = 128;
  localparam int WideSlice = 64;
  localparam int WideAddrW = 7;

  // Narrow single port: 512 x 64 in 32-bit slices, two macro rows
  localparam int NarrowDepth = 512;
  localparam int NarrowWidth = 64;
  localparam int NarrowSlice = 32;
  localparam int NarrowAddrW = 9;

  // Two port: 256 x 80, two macro rows, padded columns
  localparam int TwoDepth = 256;
  localparam int TwoWidth = 80;
  localparam int TwoAddrW = 8;

  // Shallow two port: 32 x 100 in 32 x 46 macros, padded columns
  localparam int ShallowDepth = 32;
  localparam int ShallowWidth = 100;
  localparam int ShallowAddrW = 5;

  // Shallow two port in four macro rows: 128 x 119, padded columns
  localparam int StackDepth = 128;
  localparam int StackWidth = 119;
  localparam int StackAddrW = 7;

  logic clk = 1'b0;
  int   passed = 0;
  int   failed = 0;
  int   seed;

  always #5 clk = ~clk;

  // Wide single port
  logic wide_en;
  logic [WideWidth/WideSlice-1:0] wide_we;
  logic [WideAddrW-1:0] wide_addr;
  logic [WideWidth-1:0] wide_wdata;
  logic [WideWidth-1:0] wide_rdata;
  logic [WideWidth-1:0] wide_ref[WideDepth];
  logic [WideWidth-1:0] wide_expect;
  bit wide_read;

  ceu_ram_sp #(
      .DEPTH  (WideDepth),
      .WIDTH  (WideWidth),
      .SLICE_W(WideSlice),
      .ADDR_W (WideAddrW)
  ) u_wide (
      .clk  (clk),
      .en   (wide_en),
      .we   (wide_we),
      .addr (wide_addr),
      .wdata(wide_wdata),
      .rdata(wide_rdata)
  );

  // Narrow single port
  logic narrow_en;
  logic [NarrowWidth/NarrowSlice-1:0] narrow_we;
  logic [NarrowAddrW-1:0] narrow_addr;
  logic [NarrowWidth-1:0] narrow_wdata;
  logic [NarrowWidth-1:0] narrow_rdata;
  logic [NarrowWidth-1:0] narrow_ref[NarrowDepth];
  logic [NarrowWidth-1:0] narrow_expect;
  bit narrow_read;

  ceu_ram_sp #(
      .DEPTH  (NarrowDepth),
      .WIDTH  (NarrowWidth),
      .SLICE_W(NarrowSlice),
      .ADDR_W (NarrowAddrW)
  ) u_narrow (
      .clk  (clk),
      .en   (narrow_en),
      .we   (narrow_we),
      .addr (narrow_addr),
      .wdata(narrow_wdata),
      .rdata(narrow_rdata)
  );

  // Two port
  logic two_wr_en;
  logic [TwoAddrW-1:0] two_wr_addr;
  logic [TwoWidth-1:0] two_wr_data;
  logic two_rd_en;
  logic [TwoAddrW-1:0] two_rd_addr;
  logic [TwoWidth-1:0] two_rd_data;
  logic [TwoWidth-1:0] two_ref[TwoDepth];
  logic [TwoWidth-1:0] two_expect;
  bit two_read;

  ceu_ram_1r1w #(
      .DEPTH (TwoDepth),
      .WIDTH (TwoWidth),
      .ADDR_W(TwoAddrW)
  ) u_two (
      .clk    (clk),
      .wr_en  (two_wr_en),
      .wr_addr(two_wr_addr),
      .wr_data(two_wr_data),
      .rd_en  (two_rd_en),
      .rd_addr(two_rd_addr),
      .rd_data(two_rd_data)
  );

  // Shallow two port
  logic shallow_wr_en;
  logic [ShallowAddrW-1:0] shallow_wr_addr;
  logic [ShallowWidth-1:0] shallow_wr_data;
  logic shallow_rd_en;
  logic [ShallowAddrW-1:0] shallow_rd_addr;
  logic [ShallowWidth-1:0] shallow_rd_data;
  logic [ShallowWidth-1:0] shallow_ref[ShallowDepth];
  logic [ShallowWidth-1:0] shallow_expect;
  bit shallow_read;

  ceu_ram_1r1w #(
      .DEPTH  (ShallowDepth),
      .WIDTH  (ShallowWidth),
      .ADDR_W (ShallowAddrW),
      .SHALLOW(1)
  ) u_shallow (
      .clk    (clk),
      .wr_en  (shallow_wr_en),
      .wr_addr(shallow_wr_addr),
      .wr_data(shallow_wr_data),
      .rd_en  (shallow_rd_en),
      .rd_addr(shallow_rd_addr),
      .rd_data(shallow_rd_data)
  );

  // Shallow two port in four macro rows
  logic stack_wr_en;
  logic [StackAddrW-1:0] stack_wr_addr;
  logic [StackWidth-1:0] stack_wr_data;
  logic stack_rd_en;
  logic [StackAddrW-1:0] stack_rd_addr;
  logic [StackWidth-1:0] stack_rd_data;
  logic [StackWidth-1:0] stack_ref[StackDepth];
  logic [StackWidth-1:0] stack_expect;
  bit stack_read;

  ceu_ram_1r1w #(
      .DEPTH  (StackDepth),
      .WIDTH  (StackWidth),
      .ADDR_W (StackAddrW),
      .SHALLOW(1)
  ) u_stack (
      .clk    (clk),
      .wr_en  (stack_wr_en),
      .wr_addr(stack_wr_addr),
      .wr_data(stack_wr_data),
      .rd_en  (stack_rd_en),
      .rd_addr(stack_rd_addr),
      .rd_data(stack_rd_data)
  );

  // Compare one output with its expectation, X in every bit after no read
  task automatic check(string name, bit was_read, logic [255:0] expected, logic [255:0] actual,
                       int width);
    logic [255:0] all_x;
    all_x = '0;
    for (int bit_index = 0; bit_index < width; bit_index++) all_x[bit_index] = 1'bx;
    if (!was_read) expected = all_x;
    if (actual === expected) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) begin
        $error("tb_ceu_ram: %s %s, read data %h, expected %h", name,
               was_read ? "after a read" : "after no read", actual, expected);
      end
    end
  endtask

  // Draw an address, often from a few hot words so that reads meet writes
  function automatic int pick_address(int depth);
    if ($urandom_range(99) < 50) return $urandom_range(7) * (depth / 8);
    return $urandom_range(depth - 1);
  endfunction

  function automatic logic [255:0] random_word();
    return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  // Drive one cycle of every port and note what the next edge must give
  task automatic drive();
    logic [255:0] data;
    int address;

    // Single ports: a read, a write of some slices, or nothing
    wide_en = ($urandom_range(99) < 75);
    wide_we = '0;
    if (wide_en && $urandom_range(99) < 40) begin
      while (wide_we == '0) wide_we = $urandom;
    end
    wide_addr = pick_address(WideDepth);
    data = random_word();
    wide_wdata = data[WideWidth-1:0];
    wide_read = wide_en && (wide_we == '0);
    wide_expect = wide_ref[wide_addr];
    for (int slice = 0; slice < WideWidth / WideSlice; slice++) begin
      if (wide_en && wide_we[slice]) begin
        wide_ref[wide_addr][slice*WideSlice+:WideSlice] = wide_wdata[slice*WideSlice+:WideSlice];
      end
    end

    narrow_en = ($urandom_range(99) < 75);
    narrow_we = '0;
    if (narrow_en && $urandom_range(99) < 40) begin
      while (narrow_we == '0) narrow_we = $urandom;
    end
    narrow_addr = pick_address(NarrowDepth);
    data = random_word();
    narrow_wdata = data[NarrowWidth-1:0];
    narrow_read = narrow_en && (narrow_we == '0);
    narrow_expect = narrow_ref[narrow_addr];
    for (int slice = 0; slice < NarrowWidth / NarrowSlice; slice++) begin
      if (narrow_en && narrow_we[slice]) begin
        narrow_ref[narrow_addr][slice*NarrowSlice+:NarrowSlice] =
            narrow_wdata[slice*NarrowSlice+:NarrowSlice];
      end
    end

    // Two port: a read sees the old word when the same edge writes it
    two_rd_en = ($urandom_range(99) < 60);
    two_rd_addr = pick_address(TwoDepth);
    two_wr_en = ($urandom_range(99) < 50);
    address = ($urandom_range(99) < 30) ? two_rd_addr : pick_address(TwoDepth);
    two_wr_addr = address[TwoAddrW-1:0];
    data = random_word();
    two_wr_data = data[TwoWidth-1:0];
    two_read = two_rd_en;
    two_expect = two_ref[two_rd_addr];
    if (two_wr_en) two_ref[two_wr_addr] = two_wr_data;

    shallow_rd_en = ($urandom_range(99) < 60);
    shallow_rd_addr = pick_address(ShallowDepth);
    shallow_wr_en = ($urandom_range(99) < 50);
    address = ($urandom_range(99) < 30) ? shallow_rd_addr : pick_address(ShallowDepth);
    shallow_wr_addr = address[ShallowAddrW-1:0];
    data = random_word();
    shallow_wr_data = data[ShallowWidth-1:0];
    shallow_read = shallow_rd_en;
    shallow_expect = shallow_ref[shallow_rd_addr];
    if (shallow_wr_en) shallow_ref[shallow_wr_addr] = shallow_wr_data;

    stack_rd_en = ($urandom_range(99) < 60);
    stack_rd_addr = pick_address(StackDepth);
    stack_wr_en = ($urandom_range(99) < 50);
    address = ($urandom_range(99) < 30) ? stack_rd_addr : pick_address(StackDepth);
    stack_wr_addr = address[StackAddrW-1:0];
    data = random_word();
    stack_wr_data = data[StackWidth-1:0];
    stack_read = stack_rd_en;
    stack_expect = stack_ref[stack_rd_addr];
    if (stack_wr_en) stack_ref[stack_wr_addr] = stack_wr_data;
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) $fatal(1, "tb_ceu_ram: +SEED missing");
    void'($urandom(seed));
`ifdef CEU_RAM_MACROS
    $display("tb_ceu_ram: macro bodies, seed %0d", seed);
`else
    $display("tb_ceu_ram: flop bodies, seed %0d", seed);
`endif

    // Fill every word once so that later reads have known data
    wide_en   = 1'b0;
    narrow_en = 1'b0;
    two_rd_en = 1'b0;
    two_wr_en = 1'b0;
    shallow_rd_en = 1'b0;
    stack_rd_en = 1'b0;
    shallow_wr_en = 1'b0;
    stack_wr_en = 1'b0;
    for (int word = 0; word < NarrowDepth; word++) begin
      @(negedge clk);
      data_fill(word);
    end
    @(negedge clk);
    wide_en   = 1'b0;
    narrow_en = 1'b0;
    two_wr_en = 1'b0;
    shallow_wr_en = 1'b0;
    stack_wr_en = 1'b0;
    $display("tb_ceu_ram: arrays filled, running %0d random cycles", Cycles);

    // Check each cycle's output against the last cycle's access
    wide_read = 1'b0;
    narrow_read = 1'b0;
    two_read = 1'b0;
    shallow_read = 1'b0;
    stack_read = 1'b0;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (cycle > 0) begin
        check("wide", wide_read, 256'(wide_expect), 256'(wide_rdata), WideWidth);
        check("narrow", narrow_read, 256'(narrow_expect), 256'(narrow_rdata), NarrowWidth);
        check("two-port", two_read, 256'(two_expect), 256'(two_rd_data), TwoWidth);
        check("shallow", shallow_read, 256'(shallow_expect), 256'(shallow_rd_data), ShallowWidth);
        check("shallow-rows", stack_read, 256'(stack_expect), 256'(stack_rd_data), StackWidth);
      end
      drive();
      if (cycle % 5000 == 4999) begin
        $display("tb_ceu_ram: %0d cycles, %0d passed, %0d failed", cycle + 1, passed, failed);
      end
    end

    $display("tb_ceu_ram: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Write one word of every array with random data
  task automatic data_fill(int word);
    logic [255:0] data;
    data = random_word();
    wide_en = (word < WideDepth);
    wide_we = '1;
    wide_addr = word[WideAddrW-1:0];
    wide_wdata = data[WideWidth-1:0];
    if (wide_en) wide_ref[word] = wide_wdata;
    narrow_en = 1'b1;
    narrow_we = '1;
    narrow_addr = word[NarrowAddrW-1:0];
    narrow_wdata = data[NarrowWidth-1:0];
    narrow_ref[word] = narrow_wdata;
    two_wr_en = (word < TwoDepth);
    two_wr_addr = word[TwoAddrW-1:0];
    two_wr_data = data[TwoWidth-1:0];
    if (two_wr_en) two_ref[word] = two_wr_data;
    shallow_wr_en = (word < ShallowDepth);
    shallow_wr_addr = word[ShallowAddrW-1:0];
    shallow_wr_data = data[ShallowWidth-1:0];
    if (shallow_wr_en) shallow_ref[word] = shallow_wr_data;
    stack_wr_en = (word < StackDepth);
    stack_wr_addr = word[StackAddrW-1:0];
    stack_wr_data = data[StackWidth-1:0];
    if (stack_wr_en) stack_ref[word] = stack_wr_data;
  endtask

endmodule

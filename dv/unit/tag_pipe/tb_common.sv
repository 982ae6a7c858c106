// Testbench of the RAM wrappers, SECDED coder and lowest-one finder

module tb_secded #(
    parameter int unsigned DATA_W = 64
) ();

  localparam int unsigned CheckW = (DATA_W <= 1) ? 3 : (DATA_W <= 4) ? 4 :
      (DATA_W <= 11) ? 5 : (DATA_W <= 26) ? 6 : (DATA_W <= 57) ? 7 :
      (DATA_W <= 120) ? 8 : (DATA_W <= 247) ? 9 : (DATA_W <= 502) ? 10 : 11;
  localparam int unsigned CodeW = DATA_W + CheckW;

  logic        [DATA_W-1:0] data;
  logic        [ CodeW-1:0] code;
  logic        [ CodeW-1:0] received;
  logic        [DATA_W-1:0] decoded;
  logic                     corrected;
  logic                     uncorrectable;
  int unsigned              errors;

  smn_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i(data),
      .code_o(code)
  );

  smn_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code_i         (received),
      .data_o         (decoded),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable)
  );

  task automatic check(string what, logic exp_corrected, logic exp_uncorrectable);
    #1;
    if (corrected !== exp_corrected || uncorrectable !== exp_uncorrectable ||
        (!exp_uncorrectable && decoded !== data)) begin
      errors++;
      if (errors < 10) begin
        $error("secded %0d %s: data %h code %h got %h c%b u%b", DATA_W, what, data, received,
               decoded, corrected, uncorrectable);
      end
    end
  endtask

  task automatic run(int unsigned words);
    errors = 0;
    for (int unsigned word = 0; word < words; word++) begin
      case (word)
        0: data = '0;
        1: data = '1;
        default: begin
          for (int unsigned i = 0; i < DATA_W; i += 32) data[i+:32] = $urandom();
        end
      endcase
      #1;
      if (code[DATA_W-1:0] !== data) begin
        errors++;
        $error("secded %0d: code is not systematic", DATA_W);
      end
      received = code;
      check("clean", 1'b0, 1'b0);
      for (int unsigned i = 0; i < CodeW; i++) begin
        received = code;
        received[i] ^= 1'b1;
        check("single", 1'b1, 1'b0);
      end
      for (int unsigned i = 0; i < CodeW; i++) begin
        for (int unsigned j = i + 1; j < CodeW; j++) begin
          if (word < 4 || $urandom_range(7) == 0) begin
            received = code;
            received[i] ^= 1'b1;
            received[j] ^= 1'b1;
            check("double", 1'b0, 1'b1);
          end
        end
      end
    end
    if (errors != 0) $error("secded %0d: %0d failures", DATA_W, errors);
    else $display("secded %0d: pass", DATA_W);
  endtask

endmodule

module tb_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input logic clk_i
);

  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                    req;
  logic                    we;
  logic        [AddrW-1:0] addr;
  logic        [WIDTH-1:0] wdata;
  logic        [WIDTH-1:0] rdata;
  logic        [WIDTH-1:0] model  [DEPTH];
  logic                    written[DEPTH];
  int unsigned             errors;

  smn_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  task automatic run(int unsigned cycles);
    logic [WIDTH-1:0] expected;
    logic             check_next;
    errors = 0;
    check_next = 1'b0;
    expected = '0;
    for (int unsigned i = 0; i < DEPTH; i++) written[i] = 1'b0;
    req = 1'b0;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      req  = ($urandom_range(3) != 0);
      we   = (cycle < DEPTH) || ($urandom_range(1) == 0);
      addr = AddrW'((cycle < DEPTH) ? cycle : $urandom_range(DEPTH - 1));
      for (int unsigned i = 0; i < WIDTH; i += 32) wdata[i+:32] = $urandom();
      // Read data is held until the next read
      if (req && !we) begin
        expected   = model[addr];
        check_next = written[addr];
      end
      if (req && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end
      @(posedge clk_i);
      #0.1;
      if (check_next && rdata !== expected) begin
        errors++;
        if (errors < 10)
          $error("ram_sp %0dx%0d: read %h expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end
    req = 1'b0;
    if (errors != 0) $error("ram_sp %0dx%0d: %0d failures", DEPTH, WIDTH, errors);
    else $display("ram_sp %0dx%0d: pass", DEPTH, WIDTH);
  endtask

endmodule

module tb_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input logic clk_i
);

  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                    we;
  logic                    re;
  logic        [AddrW-1:0] waddr;
  logic        [AddrW-1:0] raddr;
  logic        [WIDTH-1:0] wdata;
  logic        [WIDTH-1:0] rdata;
  logic        [WIDTH-1:0] model  [DEPTH];
  logic                    written[DEPTH];
  int unsigned             errors;

  smn_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  task automatic run(int unsigned cycles);
    logic [WIDTH-1:0] expected;
    logic             check_next;
    errors = 0;
    check_next = 1'b0;
    expected = '0;
    for (int unsigned i = 0; i < DEPTH; i++) written[i] = 1'b0;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      we = (cycle < DEPTH) || ($urandom_range(1) == 0);
      re = (cycle >= DEPTH) && ($urandom_range(2) != 0);
      waddr = AddrW'((cycle < DEPTH) ? cycle : $urandom_range(DEPTH - 1));
      // Same-row read and write now and then
      raddr = ($urandom_range(3) == 0) ? waddr : AddrW'($urandom_range(DEPTH - 1));
      for (int unsigned i = 0; i < WIDTH; i += 32) wdata[i+:32] = $urandom();
      // A read of the row being written returns the old row
      if (re) begin
        expected   = model[raddr];
        check_next = written[raddr];
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end
      @(posedge clk_i);
      #0.1;
      if (check_next && rdata !== expected) begin
        errors++;
        if (errors < 10)
          $error("ram_1r1w %0dx%0d: read %h expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end
    we = 1'b0;
    re = 1'b0;
    if (errors != 0) $error("ram_1r1w %0dx%0d: %0d failures", DEPTH, WIDTH, errors);
    else $display("ram_1r1w %0dx%0d: pass", DEPTH, WIDTH);
  endtask

endmodule

module tb_common;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // Watchdog
  initial begin
    #2000000;
    $fatal(1, "watchdog: common test did not finish");
  end

  tb_secded #(.DATA_W(64)) u_secded_64 ();
  tb_secded #(.DATA_W(54)) u_secded_54 ();
  tb_secded #(.DATA_W(59)) u_secded_59 ();
  tb_secded #(.DATA_W(8)) u_secded_8 ();
  tb_secded #(.DATA_W(1)) u_secded_1 ();

  // Tag bank shapes (full and reduced), data bank, flops, odd sizes
  tb_ram_sp #(
      .WIDTH(976),
      .DEPTH(512)
  ) u_sp_tag (
      .clk_i(clk)
  );
  tb_ram_sp #(
      .WIDTH(1072),
      .DEPTH(64)
  ) u_sp_tag_small (
      .clk_i(clk)
  );
  tb_ram_sp #(
      .WIDTH(288),
      .DEPTH(2048)
  ) u_sp_data (
      .clk_i(clk)
  );
  tb_ram_sp #(
      .WIDTH(60),
      .DEPTH(50)
  ) u_sp_flops (
      .clk_i(clk)
  );
  tb_ram_sp #(
      .WIDTH(50),
      .DEPTH(200)
  ) u_sp_odd (
      .clk_i(clk)
  );
  tb_ram_1r1w #(
      .WIDTH(256),
      .DEPTH(96)
  ) u_rf_line (
      .clk_i(clk)
  );
  tb_ram_1r1w #(
      .WIDTH(25),
      .DEPTH(500)
  ) u_rf_odd (
      .clk_i(clk)
  );
  tb_ram_1r1w #(
      .WIDTH(16),
      .DEPTH(8)
  ) u_rf_flops (
      .clk_i(clk)
  );

  // Lowest one against a loop
  logic [47:0] lowest_in;
  logic [47:0] lowest_onehot;
  logic [ 5:0] lowest_index;
  logic        lowest_valid;

  smn_lowest_one #(
      .N(48)
  ) u_lowest (
      .in_i    (lowest_in),
      .onehot_o(lowest_onehot),
      .index_o (lowest_index),
      .valid_o (lowest_valid)
  );

  task automatic run_lowest();
    int unsigned errors;
    int          expected;
    errors = 0;
    for (int unsigned trial = 0; trial < 4000; trial++) begin
      lowest_in = {$urandom(), $urandom()};
      if (trial % 3 == 0) lowest_in &= ~((48'd1 << $urandom_range(47)) - 1);
      if (trial == 0) lowest_in = '0;
      #1;
      expected = -1;
      for (int i = 47; i >= 0; i--) if (lowest_in[i]) expected = i;
      if (lowest_valid !== (expected >= 0) ||
          (expected >= 0 && (lowest_index !== 6'(expected) || lowest_onehot !== 48'd1 << expected)) ||
          (expected < 0 && lowest_onehot !== '0)) begin
        errors++;
        $error("lowest_one: in %h got %0d %h", lowest_in, lowest_index, lowest_onehot);
      end
    end
    if (errors == 0) $display("lowest_one: pass");
  endtask

  // Macro choice for the slice's arrays
`ifndef SMN_RAM_FLAT
  initial begin
    if ($bits(
            u_sp_tag.u_ram.g_macros.g_rows[1].g_columns[3].g_256x256.u_macro.wd_in
        ) != 256 || $bits(
            u_sp_tag_small.u_ram.g_macros.g_rows[0].g_columns[4].g_64x256.u_macro.wd_in
        ) != 256 || $bits(
            u_sp_data.u_ram.g_macros.g_rows[0].g_columns[7].g_2048x39.u_macro.wd_in
        ) != 39 || $bits(
            u_rf_line.u_ram.g_macros.g_rows[0].g_columns[3].g_128x64.u_macro.wdata_in
        ) != 64) begin
      $error("unexpected macro tiling");
    end
  end
`endif

  initial begin
    u_secded_64.run(40);
    u_secded_54.run(40);
    u_secded_59.run(40);
    u_secded_8.run(256);
    u_secded_1.run(2);
    run_lowest();
    fork
      u_sp_tag.run(3000);
      u_sp_tag_small.run(1000);
      u_sp_data.run(8000);
      u_sp_flops.run(1000);
      u_sp_odd.run(1000);
      u_rf_line.run(2000);
      u_rf_odd.run(3000);
      u_rf_flops.run(500);
    join
    $display("tb_common done");
    $finish;
  end

endmodule

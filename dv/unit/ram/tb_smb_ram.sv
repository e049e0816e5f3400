// RAM wrapper testbench

module tb_smb_ram_case #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = 6,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output int   errors,
    output int   checks,
    output bit   done
);

  logic              wr_en;
  logic              rd_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] rd_data;

  // Reference memory, with a written flag per word
  logic [ WIDTH-1:0] model      [DEPTH];
  bit                model_seen [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                expected_valid;

  smb_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  initial begin
    logic [ADDR_W-1:0] next_addr;
    logic [ WIDTH-1:0] next_data;

    next_data = '0;
    errors = 0;
    checks = 0;
    done = 0;
    expected_valid = 0;
    wr_en <= 1'b0;
    rd_en <= 1'b0;
    wr_addr <= '0;
    rd_addr <= '0;
    wr_data <= '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);

      // Check the word of the last read, which holds while rd_en is low
      if (expected_valid) begin
        checks++;
        if (rd_data !== expected) begin
          errors++;
          if (errors <= 4) begin
            $display("ram %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rd_data, expected);
          end
        end
      end

      // Follow the read and write this edge takes, the read seeing the old word
      if (rd_en) begin
        expected = model[rd_addr];
        expected_valid = model_seen[rd_addr];
      end
      if (wr_en) begin
        model[wr_addr] = wr_data;
        model_seen[wr_addr] = 1;
      end

      // Drive a random write and read, a quarter of them to the same word
      next_addr = ADDR_W'($urandom % DEPTH);
      for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        next_data = (next_data << 32) | WIDTH'($urandom);
      end
      wr_en <= ($urandom % 3) != 0;
      rd_en <= ($urandom % 3) != 0;
      wr_addr <= next_addr;
      rd_addr <= ($urandom % 4 == 0) ? next_addr : ADDR_W'($urandom % DEPTH);
      wr_data <= next_data;
    end
    done = 1;
  end

endmodule

module tb_smb_ram;

  localparam int CASES = 12;

  logic clk = 0;
  int   errors [CASES];
  int   checks [CASES];
  bit   done   [CASES];

  always #5 clk = ~clk;

  // Shapes of the design's RAMs and one of each tiling
  tb_smb_ram_case #(1024, 8, 10) u_case0 (clk, errors[0], checks[0], done[0]);
  tb_smb_ram_case #(1024, 10, 10) u_case1 (clk, errors[1], checks[1], done[1]);
  tb_smb_ram_case #(1024, 11, 10) u_case2 (clk, errors[2], checks[2], done[2]);
  tb_smb_ram_case #(1024, 43, 10) u_case3 (clk, errors[3], checks[3], done[3]);
  tb_smb_ram_case #(1024, 32, 10) u_case4 (clk, errors[4], checks[4], done[4]);
  tb_smb_ram_case #(1024, 392, 10) u_case5 (clk, errors[5], checks[5], done[5]);
  tb_smb_ram_case #(16, 522, 4) u_case6 (clk, errors[6], checks[6], done[6]);
  tb_smb_ram_case #(64, 512, 6) u_case7 (clk, errors[7], checks[7], done[7]);
  tb_smb_ram_case #(128, 96, 7) u_case8 (clk, errors[8], checks[8], done[8]);
  tb_smb_ram_case #(256, 64, 8) u_case9 (clk, errors[9], checks[9], done[9]);
  tb_smb_ram_case #(512, 512, 9) u_case10 (clk, errors[10], checks[10], done[10]);
  tb_smb_ram_case #(100, 75, 7) u_case11 (clk, errors[11], checks[11], done[11]);

  // Stop a hung run
  initial begin
    repeat (50000) @(posedge clk);
    $fatal(1, "watchdog: the cases did not finish");
  end

  initial begin
    int passed;
    int failed;

    $display("tb_smb_ram: %0d cases", CASES);
    for (int index = 0; index < CASES; index++) begin
      wait (done[index]);
    end

    passed = 0;
    failed = 0;
    for (int index = 0; index < CASES; index++) begin
      $display("case %0d: %0d reads checked, %0d wrong", index, checks[index], errors[index]);
      if (errors[index] == 0 && checks[index] > 0) begin
        passed++;
      end else begin
        failed++;
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("RAM wrapper returned wrong words");
    end
    $finish;
  end

endmodule

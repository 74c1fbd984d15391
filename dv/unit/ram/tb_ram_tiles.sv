// Wrapper tiling against the tile models, at shapes that split in depth and width
module tb_ram_tiles;

  localparam int CYCLES = 200000;
  localparam int CHECKS = 6;

  logic clk = 1'b0;
  logic run = 1'b0;

  always #1 clk = !clk;

  int reads_checked[CHECKS];
  int errors[CHECKS];
  int collisions[CHECKS];

  // Depths past one tile with a part-filled last row, widths that pad the last column
  ram_1p_check #(
      .DEPTH(300),
      .WIDTH(70)
  ) u_1p_300x70 (
      .clk          (clk),
      .run          (run),
      .reads_checked(reads_checked[0]),
      .errors       (errors[0])
  );

  ram_1p_check #(
      .DEPTH(8192),
      .WIDTH(64)
  ) u_1p_8192x64 (
      .clk          (clk),
      .run          (run),
      .reads_checked(reads_checked[1]),
      .errors       (errors[1])
  );

  ram_1p_check #(
      .DEPTH(1000),
      .WIDTH(45)
  ) u_1p_1000x45 (
      .clk          (clk),
      .run          (run),
      .reads_checked(reads_checked[2]),
      .errors       (errors[2])
  );

  assign collisions[0] = 0;
  assign collisions[1] = 0;
  assign collisions[2] = 0;

  ram_1r1w_check #(
      .DEPTH       (48),
      .WIDTH       (200),
      .SMALL_MACROS(1'b1)
  ) u_1r1w_48x200 (
      .clk          (clk),
      .run          (run),
      .reads_checked(reads_checked[3]),
      .collisions   (collisions[3]),
      .errors       (errors[3])
  );

  ram_1r1w_check #(
      .DEPTH(200),
      .WIDTH(100)
  ) u_1r1w_200x100 (
      .clk          (clk),
      .run          (run),
      .reads_checked(reads_checked[4]),
      .collisions   (collisions[4]),
      .errors       (errors[4])
  );

  ram_1r1w_check #(
      .DEPTH       (16),
      .WIDTH       (30),
      .SMALL_MACROS(1'b1)
  ) u_1r1w_16x30 (
      .clk          (clk),
      .run          (run),
      .reads_checked(reads_checked[5]),
      .collisions   (collisions[5]),
      .errors       (errors[5])
  );

  int passed;
  int failed;

  initial begin
    passed = 0;
    failed = 0;
    repeat (4) @(posedge clk);
    run = 1'b1;
    repeat (CYCLES) @(posedge clk);
    run = 1'b0;
    repeat (4) @(posedge clk);

    for (int index = 0; index < CHECKS; index++) begin
      $display("ram %0d: %0d reads checked, %0d same-address reads, %0d errors", index,
               reads_checked[index], collisions[index], errors[index]);
      if (errors[index] == 0 && reads_checked[index] > CYCLES / 4) passed++;
      else failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

// Random traffic on one ppy_ram_1r1w against a reference array
module ram_1r1w_check #(
    parameter  int DEPTH        = 128,
    parameter  int WIDTH        = 64,
    parameter  bit SMALL_MACROS = 1'b0,
    localparam int ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    input  logic run,
    output int   reads_checked,
    output int   collisions,
    output int   errors
);

  logic              write_en;
  logic [ADDR_W-1:0] write_addr;
  logic [ WIDTH-1:0] write_data;
  logic              read_en;
  logic [ADDR_W-1:0] read_addr;
  logic [ WIDTH-1:0] read_data;

  logic [WIDTH-1:0] reference[DEPTH];
  logic [WIDTH-1:0] expected;
  logic expect_read;

  ppy_ram_1r1w #(
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .SMALL_MACROS(SMALL_MACROS)
  ) u_ram (
      .clk       (clk),
      .write_en  (write_en),
      .write_addr(write_addr),
      .write_data(write_data),
      .read_en   (read_en),
      .read_addr (read_addr),
      .read_data (read_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = {word[WIDTH-1:0], $urandom()};
    end
    return word[WIDTH-1:0];
  endfunction

  // Addresses at the tile edges come up often
  function automatic logic [ADDR_W-1:0] random_address();
    int edge_depth = u_ram.g_macros.MACRO_DEPTH;
    int choice = $urandom_range(0, 3);
    int address;
    if (choice == 0) address = ($urandom_range(0, DEPTH - 1) / edge_depth) * edge_depth;
    else if (choice == 1) address = ($urandom_range(0, DEPTH - 1) / edge_depth) * edge_depth - 1;
    else address = $urandom_range(0, DEPTH - 1);
    if (address < 0 || address >= DEPTH) address = DEPTH - 1;
    return ADDR_W'(address);
  endfunction

  initial begin
    write_en = 1'b0;
    read_en = 1'b0;
    write_addr = '0;
    read_addr = '0;
    write_data = '0;
    expect_read = 1'b0;
    reads_checked = 0;
    collisions = 0;
    errors = 0;
    $display("ram_1r1w %0dx%0d: %0d x %0d tiles of %0dx%0d", DEPTH, WIDTH, u_ram.g_macros.ROWS,
             u_ram.g_macros.COLS, u_ram.g_macros.MACRO_DEPTH, u_ram.g_macros.MACRO_WIDTH);
  end

  // Fill every word first, so later reads never meet an unwritten word
  int fill_address = 0;

  always @(posedge clk) begin
    if (expect_read) begin
      reads_checked <= reads_checked + 1;
      if (read_data !== expected) begin
        errors <= errors + 1;
        if (errors < 5) $display("FAIL ram_1r1w %0dx%0d read %h expected %h", DEPTH, WIDTH, read_data, expected);
      end
    end

    // Operations taken at this edge. A read of the word written at the same
    // edge has no defined value on the tiles and is not checked.
    expect_read <= read_en && !(write_en && write_addr == read_addr);
    if (read_en && write_en && write_addr == read_addr) collisions <= collisions + 1;
    expected <= reference[read_addr];
    if (write_en) reference[write_addr] <= write_data;

    // Next operations
    if (!run) begin
      write_en <= 1'b0;
      read_en <= 1'b0;
    end else if (fill_address < DEPTH) begin
      write_en <= 1'b1;
      write_addr <= ADDR_W'(fill_address);
      write_data <= random_word();
      read_en <= 1'b0;
      fill_address <= fill_address + 1;
    end else begin
      logic [ADDR_W-1:0] next_read_addr;
      next_read_addr = random_address();
      write_en <= $urandom_range(0, 2) == 0;
      write_data <= random_word();
      read_en <= $urandom_range(0, 3) != 0;
      read_addr <= next_read_addr;
      write_addr <= $urandom_range(0, 7) == 0 ? next_read_addr : random_address();
    end
  end

endmodule

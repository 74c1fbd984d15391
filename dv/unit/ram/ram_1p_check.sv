// Random traffic on one ppy_ram_1p against a reference array
module ram_1p_check #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    input  logic run,
    output int   reads_checked,
    output int   errors
);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [WIDTH-1:0] reference[DEPTH];
  logic [WIDTH-1:0] expected;
  logic expect_read;

  ppy_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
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
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    expect_read = 1'b0;
    reads_checked = 0;
    errors = 0;
    $display("ram_1p %0dx%0d: %0d x %0d tiles of %0dx%0d", DEPTH, WIDTH, u_ram.g_macros.ROWS,
             u_ram.g_macros.COLS, u_ram.g_macros.MACRO_DEPTH, u_ram.g_macros.MACRO_WIDTH);
  end

  // Fill every word first, so later reads never meet an unwritten word
  int fill_address = 0;

  always @(posedge clk) begin
    if (expect_read) begin
      reads_checked <= reads_checked + 1;
      if (rdata !== expected) begin
        errors <= errors + 1;
        if (errors < 5) $display("FAIL ram_1p %0dx%0d read %h expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end

    // Operation taken at this edge
    expect_read <= en && !we;
    expected <= reference[addr];
    if (en && we) reference[addr] <= wdata;

    // Next operation
    if (!run) begin
      en <= 1'b0;
    end else if (fill_address < DEPTH) begin
      en <= 1'b1;
      we <= 1'b1;
      addr <= ADDR_W'(fill_address);
      wdata <= random_word();
      fill_address <= fill_address + 1;
    end else begin
      int kind;
      kind = $urandom_range(0, 9);
      en <= kind < 8;
      we <= kind < 3;
      addr <= random_address();
      wdata <= random_word();
    end
  end

endmodule

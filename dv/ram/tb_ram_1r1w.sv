module tb_ram_1r1w;

  // flops, one macro bank, and three banks of two macro slices
  localparam int FORMS = 3;
  localparam int DEPTHS[FORMS] = '{16, 128, 320};
  localparam int WIDTHS[FORMS] = '{32, 64, 110};
  localparam int MAX_WIDTH = 128;
  localparam int CYCLES = 20_000;
  localparam int MIN_COLLISIONS = 500;

  logic clk;
  int   finished = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic logic [MAX_WIDTH-1:0] random_word();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  for (genvar form = 0; form < FORMS; form++) begin : g_form
    localparam int DEPTH = DEPTHS[form];
    localparam int WIDTH = WIDTHS[form];
    localparam int ADDR_BITS = $clog2(DEPTH);

    logic                 wr_en;
    logic [ADDR_BITS-1:0] wr_addr;
    logic [    WIDTH-1:0] wr_data;
    logic                 rd_en;
    logic [ADDR_BITS-1:0] rd_addr;
    logic [    WIDTH-1:0] rd_data;

    hbl_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );

    // reference: a read of the row written in the same cycle sees the old data

    logic [WIDTH-1:0] rows           [DEPTH];
    bit               written        [DEPTH];
    logic [WIDTH-1:0] expected;
    bit               known = 0;
    int               checks = 0;
    int               collisions = 0;

    initial begin
      foreach (written[i]) written[i] = 0;
      forever begin
        @(posedge clk);
        if (known) begin
          if (rd_data !== expected) begin
            $fatal(1, "%0dx%0d: read %h, expected %h", DEPTH, WIDTH, rd_data, expected);
          end
          checks++;
        end
        if (rd_en) begin
          known    = written[rd_addr];
          expected = rows[rd_addr];
          if (wr_en && wr_addr == rd_addr && written[rd_addr]) collisions++;
        end
        if (wr_en) begin
          rows[wr_addr]    = wr_data;
          written[wr_addr] = 1;
        end
      end
    end

    // random traffic, with a read and a write of one row in every eighth cycle

    initial begin
      wr_en   = 1'b0;
      rd_en   = 1'b0;
      wr_addr = '0;
      rd_addr = '0;
      wr_data = '0;

      // fill every row once, so that most reads are checked
      for (int row = 0; row < DEPTH; row++) begin
        @(negedge clk);
        wr_en   = 1'b1;
        wr_addr = ADDR_BITS'(row);
        wr_data = WIDTH'(random_word());
      end

      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge clk);
        wr_en   = $urandom_range(9) < 7;
        rd_en   = $urandom_range(9) < 7;
        wr_addr = ADDR_BITS'($urandom_range(DEPTH - 1));
        rd_addr = ADDR_BITS'($urandom_range(DEPTH - 1));
        wr_data = WIDTH'(random_word());
        if (cycle % 8 == 0) begin
          wr_en   = 1'b1;
          rd_en   = 1'b1;
          rd_addr = wr_addr;
        end
      end

      @(negedge clk);
      wr_en = 1'b0;
      rd_en = 1'b0;
      repeat (3) @(negedge clk);
      if (collisions < MIN_COLLISIONS) begin
        $fatal(1, "%0dx%0d: only %0d reads of a row written in the same cycle", DEPTH, WIDTH,
               collisions);
      end
      $display("ram %0dx%0d: %0d reads checked, %0d of a row written in the same cycle", DEPTH,
               WIDTH, checks, collisions);
      finished++;
    end
  end

  initial begin
    wait (finished == FORMS);
    $display("PASS tb_ram_1r1w");
    $finish;
  end

endmodule

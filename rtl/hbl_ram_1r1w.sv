module hbl_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 wr_en,
    input  logic [ADDR_BITS-1:0] wr_addr,
    input  logic [    WIDTH-1:0] wr_data,
    input  logic                 rd_en,
    input  logic [ADDR_BITS-1:0] rd_addr,
    output logic [    WIDTH-1:0] rd_data
);

  // A read of the row written in the same cycle returns the old data in
  // every form, because the register-file macro reads before it writes.
  // The flop form reads in its own register stage to give the same result.

  localparam int unsigned FLOP_LIMIT = 4096;
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_BITS = 7;
  localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned BANK_BITS = (BANKS > 1) ? $clog2(BANKS) : 1;

  if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

  end else begin : g_macro

    // read and write ports are split into 128x64 register-file tiles
    logic [BANKS-1:0][SLICES*MACRO_WIDTH-1:0] bank_data;
    logic [SLICES*MACRO_WIDTH-1:0] wr_data_wide;

    assign wr_data_wide = (SLICES * MACRO_WIDTH)'(wr_data);

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic bank_wr;
      logic bank_rd;

      if (BANKS > 1) begin : g_sel
        assign bank_wr = wr_en && (wr_addr[ADDR_BITS-1:MACRO_ADDR_BITS] == bank);
        assign bank_rd = rd_en && (rd_addr[ADDR_BITS-1:MACRO_ADDR_BITS] == bank);
      end else begin : g_one
        assign bank_wr = wr_en;
        assign bank_rd = rd_en;
      end

      for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (bank_rd),
            .raddr_in (MACRO_ADDR_BITS'(rd_addr)),
            .rdata_out(bank_data[bank][slice*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (bank_wr),
            .waddr_in (MACRO_ADDR_BITS'(wr_addr)),
            .wdata_in (wr_data_wide[slice*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end

    if (BANKS > 1) begin : g_bank_sel
      logic [BANK_BITS-1:0] rd_bank_q;

      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_bank_q <= BANK_BITS'(rd_addr >> MACRO_ADDR_BITS);
        end
      end

      // a bank count that is not a power of two leaves select codes unused
      always_comb begin
        rd_data = bank_data[0][WIDTH-1:0];
        for (int unsigned bank = 1; bank < BANKS; bank++) begin
          if (rd_bank_q == BANK_BITS'(bank)) begin
            rd_data = bank_data[bank][WIDTH-1:0];
          end
        end
      end
    end else begin : g_one_bank
      assign rd_data = bank_data[0][WIDTH-1:0];
    end

  end

`ifndef SYNTHESIS
  ap_wr_addr_range :
  assert property (@(posedge clk) wr_en |-> 32'(wr_addr) < DEPTH)
  else $error("write address out of range");
  ap_rd_addr_range :
  assert property (@(posedge clk) rd_en |-> 32'(rd_addr) < DEPTH)
  else $error("read address out of range");
`endif

endmodule

module hbl_xgtc_bwmap_fifo #(
    parameter  int unsigned DEPTH      = 64,
    parameter  int unsigned WIDTH      = 32,
    localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    // rst_n also disables the checks at the end of the module
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  wr_en,
    input  logic [     WIDTH-1:0] wr_data,
    input  logic                  commit,
    input  logic                  rollback,
    output logic                  full,
    output logic [COUNT_BITS-1:0] count,
    output logic [     WIDTH-1:0] head,
    output logic                  head_valid,
    input  logic                  pop
);

  localparam int unsigned ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned BUFFER_DEPTH = 2;
  localparam logic [ADDR_BITS-1:0] LAST_ADDR = ADDR_BITS'(DEPTH - 1);

  typedef logic [ADDR_BITS-1:0] addr_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  function automatic addr_t next_addr(addr_t addr);
    return (addr == LAST_ADDR) ? '0 : addr + addr_t'(1);
  endfunction

  // pointers and counts

  addr_t wr_addr_q;
  addr_t base_addr_q;
  addr_t rd_addr_q;
  count_t used_q;
  count_t pending_q;
  count_t unread_q;
  count_t count_q;

  logic write;
  logic pop_fire;
  logic rd_en;
  count_t committed;
  logic [WIDTH-1:0] rd_data;

  // a rolled-back cycle discards its own write too
  assign write = wr_en && !rollback;
  assign pop_fire = pop && head_valid;
  assign committed = commit ? pending_q + count_t'(write) : '0;
  assign full = (used_q == count_t'(DEPTH));
  assign count = count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr_q <= '0;
      base_addr_q <= '0;
      rd_addr_q <= '0;
      used_q <= '0;
      pending_q <= '0;
      unread_q <= '0;
      count_q <= '0;
    end else begin
      if (rollback) begin
        wr_addr_q <= base_addr_q;
        pending_q <= '0;
        used_q <= used_q - pending_q - count_t'(pop_fire);
      end else begin
        if (write) begin
          wr_addr_q <= next_addr(wr_addr_q);
        end
        if (commit) begin
          base_addr_q <= write ? next_addr(wr_addr_q) : wr_addr_q;
          pending_q   <= '0;
        end else begin
          pending_q <= pending_q + count_t'(write);
        end
        used_q <= used_q + count_t'(write) - count_t'(pop_fire);
      end

      if (rd_en) begin
        rd_addr_q <= next_addr(rd_addr_q);
      end
      unread_q <= unread_q + committed - count_t'(rd_en);
      count_q  <= count_q + committed - count_t'(pop_fire);
    end
  end

  // storage

  hbl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (write),
      .wr_addr(wr_addr_q),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr_q),
      .rd_data(rd_data)
  );

  // show-ahead buffer

  // Two buffer entries let a read be in flight while the head is popped, so
  // the head can be popped in every cycle.
  logic [BUFFER_DEPTH-1:0][WIDTH-1:0] buffer_q;
  logic [1:0] buffer_count_q;
  logic inflight_q;
  logic [1:0] buffer_taken;
  logic push_slot;

  assign buffer_taken = buffer_count_q + 2'(inflight_q) - 2'(pop_fire);
  assign rd_en = (unread_q != '0) && (buffer_taken < 2'(BUFFER_DEPTH));
  assign push_slot = 1'(buffer_count_q - 2'(pop_fire));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_count_q <= '0;
      inflight_q <= 1'b0;
    end else begin
      buffer_count_q <= buffer_taken;
      inflight_q <= rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_fire) begin
      buffer_q[0] <= buffer_q[1];
    end
    if (inflight_q) begin
      buffer_q[push_slot] <= rd_data;
    end
  end

  assign head = buffer_q[0];
  assign head_valid = (buffer_count_q != '0);

`ifndef SYNTHESIS
  ap_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en && !rollback |-> !full)
  else $error("write to a full queue");

  ap_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(used_q) <= DEPTH)
  else $error("queue holds more than its depth");

  ap_commit_or_rollback :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit && rollback))
  else $error("commit and rollback in one cycle");

  ap_counts_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(unread_q) <= 32'(count_q)) && (32'(count_q) + 32'(pending_q) == 32'(used_q)))
  else $error("queue counts disagree");

  ap_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(buffer_count_q) + 32'(inflight_q) <= BUFFER_DEPTH)
  else $error("show-ahead buffer overrun");

  ap_buffer_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(buffer_count_q) + 32'(inflight_q) + 32'(unread_q) == 32'(count_q))
  else $error("committed entries lost between the RAM and the buffer");

  ap_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && !pop |=> head_valid && $stable(
      head
  ))
  else $error("head changed without a pop");
`endif

endmodule

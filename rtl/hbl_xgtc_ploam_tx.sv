module hbl_xgtc_ploam_tx #(
    parameter  hbl_pkg::hbl_cfg_t Cfg          = hbl_pkg::HBL_CFG_XGSPON_W64,
    localparam int unsigned       MESSAGE_BITS = hbl_xgtc_us_framer_pkg::MESSAGE_BITS,
    localparam int unsigned       COUNT_BITS   = hbl_xgtc_us_framer_pkg::PLOAM_TX_COUNT_BITS
) (
    input  logic                    clk,
    // rst_n also disables the checks at the end of the module
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // write port of the register file
    input  logic [MESSAGE_BITS-1:0] wr_message,
    input  logic                    wr_push,
    input  logic [MESSAGE_BITS-1:0] default_message,
    output logic [  COUNT_BITS-1:0] count,
    // read port of the framer
    input  logic                    open,
    input  logic                    pop,
    output logic [MESSAGE_BITS-1:0] head,
    output logic                    sent,
    output logic                    sent_default
);

  localparam int unsigned DEPTH = Cfg.ploam_tx_depth;
  localparam int unsigned SLOT_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [SLOT_BITS-1:0] LAST_SLOT = SLOT_BITS'(DEPTH - 1);
  localparam logic [COUNT_BITS-1:0] FULL = COUNT_BITS'(DEPTH);

  typedef logic [SLOT_BITS-1:0] slot_t;

  function automatic slot_t next_slot(slot_t slot);
    return (slot == LAST_SLOT) ? '0 : slot + 1'b1;
  endfunction

  // message slots

  logic  [MESSAGE_BITS-1:0] slot_q       [DEPTH];
  slot_t                    write_slot_q;
  slot_t                    read_slot_q;
  logic  [  COUNT_BITS-1:0] count_q;
  logic                     from_fifo_q;
  logic                     push;
  logic                     take;

  assign push = wr_push && (count_q != FULL);
  assign take = pop && from_fifo_q;

  always_ff @(posedge clk) begin
    if (push) begin
      slot_q[write_slot_q] <= wr_message;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_slot_q <= '0;
      read_slot_q  <= '0;
      count_q      <= '0;
    end else begin
      if (push) begin
        write_slot_q <= next_slot(write_slot_q);
      end
      if (take) begin
        read_slot_q <= next_slot(read_slot_q);
      end
      count_q <= count_q + COUNT_BITS'(push) - COUNT_BITS'(take);
    end
  end

  assign count = count_q;

  // message source of the open PLOAMu

  // The choice is held from the header to the pop, so that a message pushed
  // into an empty FIFO during a default message cannot replace its tail.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      from_fifo_q <= 1'b0;
    end else if (open) begin
      from_fifo_q <= (count_q != '0);
    end else if (pop) begin
      from_fifo_q <= 1'b0;
    end
  end

  // read through constant indices, as the depth need not be a power of two
  always_comb begin
    head = default_message;
    for (int i = 0; i < DEPTH; i++) begin
      if (from_fifo_q && read_slot_q == SLOT_BITS'(i)) begin
        head = slot_q[i];
      end
    end
  end

  // events

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent         <= 1'b0;
      sent_default <= 1'b0;
    end else begin
      sent         <= pop && from_fifo_q;
      sent_default <= pop && !from_fifo_q;
    end
  end

`ifndef SYNTHESIS
  ap_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= FULL)
  else $error("more PLOAM messages held than the depth");

  ap_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) wr_push |-> count_q != FULL)
  else $error("a PLOAM message pushed into a full FIFO");

  ap_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      (count_q == '0 || count_q == FULL) |-> write_slot_q == read_slot_q)
  else $error("PLOAM transmit pointers disagree with the count");

  ap_fifo_head_held :
  assert property (@(posedge clk) disable iff (!rst_n) from_fifo_q |-> count_q != '0)
  else $error("a queued PLOAM message was open in an empty FIFO");

  ap_open_pop_order :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> !pop)
  else $error("a PLOAMu opened and popped in one cycle");
`endif

endmodule

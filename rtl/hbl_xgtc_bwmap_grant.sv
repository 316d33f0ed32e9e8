module hbl_xgtc_bwmap_grant #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    parameter type grant_req_t = hbl_pkg::hbl_grant_req_t,
    localparam int unsigned FEC_PROFILES = 2 ** hbl_xgtc_pkg::BURST_PROFILE_BITS,
    localparam int unsigned SUM_BITS = hbl_xgtc_pkg::GRANT_SIZE_BITS + 1
) (
    input  logic                                              clk,
    // rst_n also disables the checks at the end of the module
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    output logic                                              room,
    input  logic                                              in_valid,
    input  logic       [   hbl_xgtc_pkg::START_TIME_BITS-1:0] in_start,
    input  logic       [                        SUM_BITS-1:0] in_sum,
    input  logic                                              in_ploamu,
    input  logic       [hbl_xgtc_pkg::BURST_PROFILE_BITS-1:0] in_profile,
    input  logic                                              in_random,
    input  logic       [               hbl_pkg::SFC_BITS-1:0] in_sfc,
    input  logic       [                    FEC_PROFILES-1:0] profile_fec,
    input  logic       [   hbl_xgtc_pkg::START_TIME_BITS-1:0] random_range,
    input  logic       [                                31:0] random_seed,
    input  logic                                              random_seed_load,
    output logic                                              grant_valid,
    input  logic                                              grant_ready,
    output grant_req_t                                        grant
);

  import hbl_pkg::*;
  import hbl_xgtc_pkg::*;

  localparam int unsigned DEPTH = Cfg.max_grants;
  localparam int unsigned RESERVE_BITS = $clog2(DEPTH + 1);
  localparam int unsigned TIME_BITS = START_TIME_BITS;
  localparam int unsigned SCALE_BITS = TIME_BITS + 1;
  localparam int unsigned HALF_BITS = TIME_BITS / 2;
  localparam int unsigned PARTIAL_BITS = HALF_BITS + SCALE_BITS;
  localparam int unsigned PRODUCT_BITS = TIME_BITS + SCALE_BITS;
  localparam int unsigned SEED_TIME_BITS = SCRAMBLER_BITS - SFC_BITS;
  localparam int unsigned LFSR_BITS = 32;
  localparam int unsigned HEADER_WORDS = 1;
  localparam int unsigned TRAILER_WORDS = 1;
  localparam int unsigned PLOAMU_WORDS = PLOAM_BYTES / 4;
  localparam logic [TIME_BITS-1:0] LAST_WORD = TIME_BITS'(us_frame_words(Cfg) - 1);
  localparam logic [TIME_BITS-1:0] LENGTH_MAX = '1;

  typedef logic [TIME_BITS-1:0] time_t;

  typedef struct packed {
    logic [SFC_BITS-1:0]           sfc;
    logic [SEED_TIME_BITS-1:0]     seed_time;
    time_t                         start;
    time_t                         length;
    logic [BURST_PROFILE_BITS-1:0] profile;
    logic                          fec_on;
  } entry_t;

  // x^32 + x^22 + x^2 + x + 1, shifted towards the most significant bit
  function automatic logic [LFSR_BITS-1:0] lfsr_step(logic [LFSR_BITS-1:0] state);
    return {state[LFSR_BITS-2:0], state[31] ^ state[21] ^ state[1] ^ state[0]};
  endfunction

  // descriptor reservations

  // A closed burst takes its place here in its closing cycle, before it
  // reaches the FIFO, so a full FIFO is seen by the next burst at once.
  logic [RESERVE_BITS-1:0] reserved_q;
  logic handshake;

  assign handshake = grant_valid && grant_ready;
  assign room = (reserved_q != RESERVE_BITS'(DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + RESERVE_BITS'(in_valid) - RESERVE_BITS'(handshake);
    end
  end

  // stage 1: capture and draw

  logic [5:0] valid_q;
  logic [LFSR_BITS-1:0] lfsr_q;
  logic [LFSR_BITS-1:0] lfsr_next;
  logic [SUM_BITS-1:0] sum1_q;
  logic ploamu1_q;
  logic random1_q;
  logic [TIME_BITS-1:0] draw1_q;
  entry_t entry1_q;

  assign lfsr_next = lfsr_step(lfsr_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      lfsr_q  <= LFSR_BITS'(1);
    end else begin
      valid_q <= {valid_q[4:0], in_valid};
      if (random_seed_load) begin
        lfsr_q <= random_seed;
      end else if (in_valid && in_random) begin
        lfsr_q <= lfsr_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      sum1_q <= in_sum;
      ploamu1_q <= in_ploamu;
      random1_q <= in_random;
      draw1_q <= lfsr_next[TIME_BITS-1:0];
      entry1_q.sfc <= in_sfc;
      entry1_q.seed_time <= in_start[SEED_TIME_BITS-1:0];
      entry1_q.start <= in_start;
      entry1_q.length <= '0;
      entry1_q.profile <= in_profile;
      entry1_q.fec_on <= profile_fec[in_profile];
    end
  end

  // stage 2: length and room

  logic [SUM_BITS:0] length_sum;
  time_t room2_q;
  logic random2_q;
  logic [TIME_BITS-1:0] draw2_q;
  entry_t entry2_q;

  assign length_sum = (SUM_BITS + 1)'(sum1_q) + (SUM_BITS + 1)'(HEADER_WORDS + TRAILER_WORDS) +
      (ploamu1_q ? (SUM_BITS + 1)'(PLOAMU_WORDS) : '0);

  always_ff @(posedge clk) begin
    room2_q <= (entry1_q.start >= LAST_WORD) ? '0 : LAST_WORD - entry1_q.start;
    random2_q <= random1_q;
    draw2_q <= draw1_q;
    entry2_q <= entry1_q;
    entry2_q.length <= (length_sum[SUM_BITS:TIME_BITS] != '0) ? LENGTH_MAX : length_sum[TIME_BITS-1:0];
  end

  // stage 3: bound of the delay

  logic [SCALE_BITS-1:0] scale3_q;
  logic [TIME_BITS-1:0] draw3_q;
  entry_t entry3_q;
  time_t bound;

  assign bound = !random2_q ? '0 : (random_range < room2_q) ? random_range : room2_q;

  always_ff @(posedge clk) begin
    scale3_q <= SCALE_BITS'(bound) + SCALE_BITS'(1);
    draw3_q  <= draw2_q;
    entry3_q <= entry2_q;
  end

  // stage 4: partial products

  logic [PARTIAL_BITS-1:0] partial_high4_q;
  logic [PARTIAL_BITS-1:0] partial_low4_q;
  entry_t entry4_q;

  always_ff @(posedge clk) begin
    partial_high4_q <= PARTIAL_BITS'(draw3_q[TIME_BITS-1:HALF_BITS]) * PARTIAL_BITS'(scale3_q);
    partial_low4_q <= PARTIAL_BITS'(draw3_q[HALF_BITS-1:0]) * PARTIAL_BITS'(scale3_q);
    entry4_q <= entry3_q;
  end

  // stage 5: delay, the draw scaled to 0 .. bound

  logic [PRODUCT_BITS-1:0] product;
  time_t delay5_q;
  entry_t entry5_q;

  assign product = (PRODUCT_BITS'(partial_high4_q) << HALF_BITS) + PRODUCT_BITS'(partial_low4_q);

  always_ff @(posedge clk) begin
    delay5_q <= product[PRODUCT_BITS-2-:TIME_BITS];
    entry5_q <= entry4_q;
  end

  // stage 6: start, then the FIFO

  entry_t entry6_q;
  entry_t written;

  always_ff @(posedge clk) begin
    entry6_q <= entry5_q;
    entry6_q.start <= entry5_q.start + delay5_q;
  end

  assign written = entry6_q;

  entry_t head;
  logic unused_product;
  logic unused_full;
  logic [RESERVE_BITS-1:0] unused_count;

  hbl_xgtc_bwmap_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(entry_t))
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_en     (valid_q[5]),
      .wr_data   (written),
      .commit    (valid_q[5]),
      .rollback  (1'b0),
      .full      (unused_full),
      .count     (unused_count),
      .head      (head),
      .head_valid(grant_valid),
      .pop       (grant_ready)
  );

  assign unused_product = ^{product[PRODUCT_BITS-1], product[TIME_BITS-1:0]};

  // descriptor

  logic [GRANT_TAG_BITS-1:0] tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else if (handshake) begin
      tag_q <= tag_q + GRANT_TAG_BITS'(1);
    end
  end

  always_comb begin
    grant = '0;
    grant.tag = tag_q;
    grant.sfc_low = head.sfc[SFC_LOW_BITS-1:0];
    grant.start = head.start;
    grant.length = head.length;
    grant.profile = PROFILE_BITS'(head.profile);
    grant.fec_on = head.fec_on;
    grant.seed = {head.sfc, head.seed_time};
    grant.start_ref = 1'b1;
  end

`ifndef SYNTHESIS
  ap_reserve_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> room)
  else $error("descriptor accepted with every place reserved");

  ap_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q[5] |-> !unused_full)
  else $error("descriptor written to a full FIFO");

  ap_grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !grant_ready |=> grant_valid && $stable(
      grant
  ))
  else $error("descriptor changed while waiting");

  ap_delay_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[4] |-> 32'(delay5_q) + 32'(entry5_q.start) <= 32'(LAST_WORD) || delay5_q == '0)
  else $error("random delay past the upstream frame");
`endif

endmodule

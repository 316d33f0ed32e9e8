module hbl_aes128 #(
    localparam int unsigned BLOCK_BITS = hbl_xgtc_pkg::AES_BLOCK_BITS,
    localparam int unsigned KEY_BITS   = hbl_xgtc_pkg::AES_KEY_BITS
) (
    input  logic                  clk,
    // rst_n is also sampled by the checks at the end of the module
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  in_valid,
    input  logic [BLOCK_BITS-1:0] in_block,
    input  logic [  KEY_BITS-1:0] in_key,
    output logic                  out_valid,
    output logic [BLOCK_BITS-1:0] out_block
);

  localparam int unsigned ROUNDS = 10;
  localparam int unsigned LATENCY = hbl_xgtc_pkg::AES_LATENCY;
  localparam int unsigned BYTE_BITS = 8;
  localparam logic [BYTE_BITS-1:0] AES_POLY_LOW = 8'h1b;

  if (ROUNDS + 1 != LATENCY) begin : g_bad_latency
    $error("the pipeline has one stage a round plus the initial key addition");
  end

  typedef logic [BYTE_BITS-1:0] byte_t;
  typedef logic [BLOCK_BITS-1:0] block_t;
  typedef logic [KEY_BITS-1:0] key_t;

  // run at elaboration only
  /* verilator coverage_off */
  // 1, 2, 4, ... doubled in GF(2^8) from round 1 on
  function automatic byte_t round_constant(int unsigned round);
    byte_t value;
    value = 8'h01;
    for (int unsigned i = 1; i < round; i++) begin
      value = {value[BYTE_BITS-2:0], 1'b0} ^ (value[BYTE_BITS-1] ? AES_POLY_LOW : '0);
    end
    return value;
  endfunction
  /* verilator coverage_on */

  // Stage s holds the state after round s and the round key s it used. Every
  // block carries its own keys down the pipeline, so the key may change in
  // every cycle.
  block_t state_q[ROUNDS+1];
  key_t key_q[ROUNDS];
  logic [ROUNDS:0] valid_q;

  // The first stage loads only a launched block. Every later stage is a
  // function of the one before it, so the whole pipeline then holds still
  // between launches.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      state_q[0] <= in_block ^ in_key;
      key_q[0]   <= in_key;
    end
  end

  // rounds, each beside the key expansion step that makes its key
  for (genvar round = 1; round <= ROUNDS; round++) begin : g_round
    key_t   round_key;
    block_t round_state;

    hbl_aes128_key_step #(
        .ROUND_CONSTANT(round_constant(round))
    ) u_key_step (
        .key     (key_q[round-1]),
        .next_key(round_key)
    );

    hbl_aes128_round #(
        .MIX_COLUMNS(round < ROUNDS)
    ) u_round (
        .state     (state_q[round-1]),
        .round_key (round_key),
        .next_state(round_state)
    );

    always_ff @(posedge clk) begin
      state_q[round] <= round_state;
    end

    if (round < ROUNDS) begin : g_key
      always_ff @(posedge clk) begin
        key_q[round] <= round_key;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ROUNDS-1:0], in_valid};
    end
  end

  assign out_valid = valid_q[ROUNDS];
  assign out_block = state_q[ROUNDS];

`ifndef SYNTHESIS
  ap_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid))
  else $error("block valid unknown");

  ap_input_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown({in_block, in_key}))
  else $error("block or key unknown at launch");

  // A block on the edge that releases the reset is not taken, but the disable
  // has already let go there, so the launch also needs the sampled reset high.
  ap_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && rst_n |-> ##LATENCY out_valid)
  else $error("ciphertext missing %0d cycles after its block", LATENCY);

  ap_output_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |-> ##LATENCY !out_valid)
  else $error("ciphertext without a block %0d cycles before", LATENCY);

  ap_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_block))
  else $error("ciphertext unknown");
`endif

endmodule

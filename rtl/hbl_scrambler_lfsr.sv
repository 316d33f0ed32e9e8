module hbl_scrambler_lfsr #(
    parameter int unsigned WIDTH = 64,
    localparam int unsigned STATE_BITS = hbl_pkg::SCRAMBLER_BITS
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  load,
    input  logic [STATE_BITS-1:0] seed,
    input  logic                  advance,
    output logic [     WIDTH-1:0] keystream
);

  localparam int unsigned TAP = hbl_pkg::SCRAMBLER_TAP;
  localparam int unsigned RUN_BITS = WIDTH + STATE_BITS;

  typedef logic [RUN_BITS-1:0] run_t;

  // the state holds the next STATE_BITS keystream bits, earliest in the msb
  logic [STATE_BITS-1:0] state_q;
  run_t run;

  // k(n) = k(n - TAP) ^ k(n - STATE_BITS), unrolled over a word and a state.
  // Run bit RUN_BITS-1-i is k(m + i) for the word that starts at k(m).
  function automatic run_t unroll(logic [STATE_BITS-1:0] state);
    logic [RUN_BITS-1:0] bits;
    bits = '0;
    bits[RUN_BITS-1-:STATE_BITS] = state;
    for (int unsigned i = STATE_BITS; i < RUN_BITS; i++) begin
      bits[RUN_BITS-1-i] = bits[RUN_BITS-1-(i-TAP)] ^ bits[RUN_BITS-1-(i-STATE_BITS)];
    end
    return bits;
  endfunction

  assign run = unroll(state_q);
  assign keystream = run[RUN_BITS-1-:WIDTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
    end else if (load) begin
      state_q <= seed;
    end else if (advance) begin
      state_q <= run[STATE_BITS-1:0];
    end
  end

`ifndef SYNTHESIS
  ap_load_takes_seed :
  assert property (@(posedge clk) disable iff (!rst_n) load |=> state_q == $past(seed))
  else $error("keystream did not restart from the seed");

  ap_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !load && !advance |=> $stable(state_q))
  else $error("keystream moved without advance");

  ap_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({load, advance}))
  else $error("keystream control unknown");
`endif

endmodule

module hbl_rs_keq #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    parameter int unsigned TAG_BITS = 3,
    localparam int unsigned SYNDROMES = hbl_pkg::DS_RS_PARITY,
    localparam int unsigned T = hbl_pkg::DS_RS_T,
    localparam int unsigned LENGTH_BITS = $clog2(SYNDROMES + 1)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              syn_valid,
    input  logic            [   TAG_BITS-1:0] syn_tag,
    input  hbl_gf_pkg::gf_t [  SYNDROMES-1:0] syndromes,
    output logic                              keq_valid,
    output logic            [   TAG_BITS-1:0] keq_tag,
    output hbl_gf_pkg::gf_t [            T:0] lambda,
    output hbl_gf_pkg::gf_t [          T-1:0] omega,
    output logic            [LENGTH_BITS-1:0] register_length
);

  import hbl_gf_pkg::*;

  // reformulated inversionless berlekamp-massey over 3t+1 processing elements
  localparam int unsigned CELLS = 3 * T + 1;
  localparam int unsigned STEPS_PER_CYCLE = Cfg.width / 32;
  localparam int unsigned CYCLES = SYNDROMES / STEPS_PER_CYCLE;
  localparam int unsigned COUNT_BITS = $clog2(CYCLES + 1);
  localparam int unsigned SKEW_BITS = LENGTH_BITS + 2;

  typedef logic signed [SKEW_BITS-1:0] skew_t;

  gf_t   [     CELLS-1:0] delta_q;
  gf_t   [     CELLS-1:0] theta_q;
  gf_t                    gamma_q;
  skew_t                  skew_q;

  gf_t   [     CELLS-1:0] delta_next;
  gf_t   [     CELLS-1:0] theta_next;
  gf_t                    gamma_next;
  skew_t                  skew_next;

  logic                   busy_q;
  logic  [COUNT_BITS-1:0] count_q;

  // iterations of one cycle
  always_comb begin
    gf_t [CELLS:0] delta_step;
    gf_t discrepancy;

    delta_next = delta_q;
    theta_next = theta_q;
    gamma_next = gamma_q;
    skew_next  = skew_q;

    for (int step = 0; step < STEPS_PER_CYCLE; step++) begin
      delta_step  = {gf_t'(0), delta_next};
      discrepancy = delta_next[0];

      for (int i = 0; i < CELLS; i++) begin
        delta_next[i] = gf_mul(gamma_next, delta_step[i+1]) ^ gf_mul(discrepancy, theta_next[i]);
      end

      if (discrepancy != '0 && skew_next >= 0) begin
        for (int i = 0; i < CELLS; i++) begin
          theta_next[i] = delta_step[i+1];
        end
        gamma_next = discrepancy;
        skew_next  = -skew_next - skew_t'(1);
      end else begin
        skew_next = skew_next + skew_t'(1);
      end
    end
  end

  // load and iterate
  always_ff @(posedge clk) begin
    if (syn_valid) begin
      for (int i = 0; i < CELLS; i++) begin
        delta_q[i] <= (i < SYNDROMES) ? syndromes[i] : ((i == 3 * T) ? gf_t'(1) : gf_t'(0));
        theta_q[i] <= (i < SYNDROMES) ? syndromes[i] : ((i == 3 * T) ? gf_t'(1) : gf_t'(0));
      end
      gamma_q <= gf_t'(1);
    end else if (busy_q) begin
      delta_q <= delta_next;
      theta_q <= theta_next;
      gamma_q <= gamma_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q    <= 1'b0;
      count_q   <= '0;
      skew_q    <= '0;
      keq_valid <= 1'b0;
      keq_tag   <= '0;
    end else begin
      keq_valid <= 1'b0;
      if (syn_valid) begin
        busy_q  <= 1'b1;
        count_q <= '0;
        skew_q  <= '0;
        keq_tag <= syn_tag;
      end else if (busy_q) begin
        skew_q  <= skew_next;
        count_q <= count_q + 1'b1;
        if (count_q == COUNT_BITS'(CYCLES - 1)) begin
          busy_q    <= 1'b0;
          keq_valid <= 1'b1;
        end
      end
    end
  end

  // results stay in the cells until the next load
  always_comb begin
    for (int i = 0; i <= T; i++) begin
      lambda[i] = delta_q[T+i];
    end
    for (int i = 0; i < T; i++) begin
      omega[i] = delta_q[i];
    end
  end

  // after 2t steps the skew is 2t - 2L, so L = t - skew / 2
  assign register_length = LENGTH_BITS'(T) - LENGTH_BITS'(skew_q >>> 1);

`ifndef SYNTHESIS
  ap_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) syn_valid |-> !busy_q)
  else $error("syndromes arrived while the key equation was still being solved");

  ap_fixed_time :
  assert property (@(posedge clk) disable iff (!rst_n) syn_valid |-> ##(CYCLES+1) keq_valid)
  else $error("key equation solver did not finish on time");

  ap_done_after_busy :
  assert property (@(posedge clk) disable iff (!rst_n) keq_valid |-> $past(busy_q))
  else $error("result without a solve");

  ap_skew_even :
  assert property (@(posedge clk) disable iff (!rst_n) keq_valid |-> !skew_q[0])
  else $error("odd skew after 2t steps");
`endif

endmodule

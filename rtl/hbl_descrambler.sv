module hbl_descrambler #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    localparam int unsigned W = Cfg.width
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                  [                W-1:0] in_data,
    input  hbl_pkg::hbl_ds_side_t                         in_side,
    input  logic                  [hbl_pkg::SFC_BITS-1:0] in_sfc,
    output logic                  [                W-1:0] out_data,
    output hbl_pkg::hbl_ds_side_t                         out_side
);

  localparam int unsigned SEED_FILL = hbl_pkg::SCRAMBLER_BITS - hbl_pkg::SFC_BITS;

  logic [W-1:0] data_q;
  hbl_pkg::hbl_ds_side_t side_q;
  logic frame_start;
  logic scrambled;
  logic [W-1:0] keystream;

  // the seed is loaded one word ahead, so the keystream restarts exactly
  // when the first payload word sits in the input register
  assign frame_start = in_side.valid && in_side.first_cw && in_side.cw_start;
  assign scrambled   = side_q.valid && !side_q.psbd;

  hbl_scrambler_lfsr #(
      .WIDTH(W)
  ) u_lfsr (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (frame_start),
      .seed     ({in_sfc, {SEED_FILL{1'b1}}}),
      .advance  (scrambled),
      .keystream(keystream)
  );

  // input register

  always_ff @(posedge clk) begin
    data_q <= in_data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_q <= '0;
    end else begin
      side_q <= in_side;
    end
  end

  // descramble

  always_ff @(posedge clk) begin
    out_data <= scrambled ? data_q ^ keystream : data_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_side <= '0;
    end else begin
      out_side <= side_q;
    end
  end

`ifndef SYNTHESIS
  // the word ahead of a frame's first payload word is a PSBd word or idle,
  // so a reload never drops a keystream word still in use
  ap_start_after_psbd :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> !scrambled)
  else $error("first payload word does not follow the PSBd");

  ap_start_not_psbd :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> !in_side.psbd)
  else $error("first payload word marked as PSBd");

  ap_seed_known :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> !$isunknown(in_sfc))
  else $error("scrambler seed unknown at the frame start");
`endif

endmodule

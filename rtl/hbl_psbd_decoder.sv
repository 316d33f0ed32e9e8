module hbl_psbd_decoder #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    localparam int unsigned W = Cfg.width
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                      [                W-1:0] in_data,
    input  hbl_pkg::hbl_ds_side_t                             in_side,
    output logic                      [                W-1:0] out_data,
    output hbl_pkg::hbl_ds_side_t                             out_side,
    output logic                      [hbl_pkg::SFC_BITS-1:0] out_sfc,
    output hbl_pkg::hbl_frame_info_t                          frame_info,
    output hbl_pkg::hbl_psbd_status_t                         status,
    output hbl_pkg::hbl_psbd_event_t                          events
);

  import hbl_pkg::*;

  localparam int unsigned STRUCT_BITS = 64;
  localparam int unsigned STRUCT_WORDS = STRUCT_BITS / W;
  localparam int unsigned PSBD_WORDS = psbd_words(Cfg);
  localparam int unsigned INDEX_BITS = $clog2(PSBD_WORDS + 1);
  localparam int unsigned SFC_LAST_WORD = 2 * STRUCT_WORDS - 1;
  localparam int unsigned PONID_LAST_WORD = 3 * STRUCT_WORDS - 1;
  localparam int unsigned HEC_LATENCY = 4;

  // the frame result is ready HEC_LATENCY + 1 cycles after the PON-ID's last
  // word, which is the cycle before the first payload word enters the output
  // stage
  localparam int unsigned DELAY = HEC_LATENCY + 2;

  localparam logic HEC_TAG_SFC = 1'b0;
  localparam logic HEC_TAG_PONID = 1'b1;

  // PSBd word tracking

  logic [INDEX_BITS-1:0] index_q;
  logic [INDEX_BITS-1:0] word_index;
  logic psbd_word;
  logic open_q;
  logic gap_q;
  logic restart_q;
  logic [FRAME_TAG_BITS-1:0] frame_tag_q;

  assign word_index = in_side.sof ? '0 : index_q;
  assign psbd_word  = in_side.valid && in_side.psbd && (in_side.sof || open_q);

  // a sof after an idle gap is the frame that declared sync
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
      open_q <= 1'b0;
      gap_q <= 1'b1;
      restart_q <= 1'b0;
      frame_tag_q <= '0;
    end else begin
      if (!in_side.valid) begin
        open_q <= 1'b0;
        gap_q  <= 1'b1;
      end else if (in_side.sof) begin
        open_q <= 1'b1;
        gap_q <= 1'b0;
        restart_q <= gap_q;
        frame_tag_q <= in_side.frame_tag;
      end
      if (psbd_word) begin
        index_q <= word_index + 1'b1;
      end
    end
  end

  // structure capture and decode launch

  logic [STRUCT_BITS-1:0] structure_q;
  logic sfc_end;
  logic ponid_end;
  logic launch_q;
  logic launch_tag_q;

  assign sfc_end   = psbd_word && (word_index == INDEX_BITS'(SFC_LAST_WORD));
  assign ponid_end = psbd_word && (word_index == INDEX_BITS'(PONID_LAST_WORD));

  if (STRUCT_WORDS == 1) begin : g_whole_word
    always_ff @(posedge clk) begin
      if (psbd_word) begin
        structure_q <= in_data;
      end
    end
  end else begin : g_split_word
    always_ff @(posedge clk) begin
      if (psbd_word) begin
        structure_q <= {structure_q[STRUCT_BITS-W-1:0], in_data};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_q <= 1'b0;
      launch_tag_q <= HEC_TAG_SFC;
    end else begin
      launch_q <= sfc_end || ponid_end;
      launch_tag_q <= ponid_end ? HEC_TAG_PONID : HEC_TAG_SFC;
    end
  end

  logic hec_valid;
  logic hec_tag;
  logic [SFC_BITS-1:0] hec_field;
  logic hec_ok;

  hbl_hec_decoder #(
      .TAG_BITS(1)
  ) u_hec (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (launch_q),
      .in_tag   (launch_tag_q),
      .in_code  (structure_q ^ PSBD_MASK),
      .out_valid(hec_valid),
      .out_tag  (hec_tag),
      .out_field(hec_field),
      .out_ok   (hec_ok)
  );

  // SFC result, held for the PON-ID

  logic [SFC_BITS-1:0] sfc_q;
  logic sfc_ok_q;

  always_ff @(posedge clk) begin
    if (hec_valid && (hec_tag == HEC_TAG_SFC)) begin
      sfc_q <= hec_field;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfc_ok_q <= 1'b0;
    end else if (hec_valid && (hec_tag == HEC_TAG_SFC)) begin
      sfc_ok_q <= hec_ok;
    end
  end

  // frame update, once both structures are decoded

  logic commit;
  logic prediction_empty;
  logic sfc_jump;
  logic ponid_change;
  logic [SFC_BITS-1:0] prediction_q;
  logic prediction_valid_q;
  logic [SFC_BITS-1:0] last_sfc_q;
  logic [PONID_BITS-1:0] ponid_q;
  logic ponid_known_q;
  logic [SFC_BITS-1:0] frame_sfc_q;
  logic frame_discard_q;

  assign commit = hec_valid && (hec_tag == HEC_TAG_PONID);
  assign prediction_empty = restart_q || !prediction_valid_q;
  assign sfc_jump = sfc_ok_q && !prediction_empty && (sfc_q != prediction_q);
  assign ponid_change = hec_ok && (!ponid_known_q || (hec_field != ponid_q));

  // the prediction steps through a failed SFC, so one lost frame is no jump
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prediction_q <= '0;
      prediction_valid_q <= 1'b0;
      last_sfc_q <= '0;
      ponid_q <= '0;
      ponid_known_q <= 1'b0;
      frame_sfc_q <= '0;
      frame_discard_q <= 1'b0;
    end else if (commit) begin
      prediction_q <= (sfc_ok_q ? sfc_q : prediction_q) + 1'b1;
      prediction_valid_q <= sfc_ok_q || !prediction_empty;
      if (sfc_ok_q) begin
        last_sfc_q <= sfc_q;
      end
      if (ponid_change) begin
        ponid_q <= hec_field;
        ponid_known_q <= 1'b1;
      end
      frame_sfc_q <= sfc_q;
      frame_discard_q <= !sfc_ok_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_info <= '0;
      events <= '0;
    end else begin
      frame_info.valid <= commit;
      if (commit) begin
        frame_info.frame_tag <= frame_tag_q;
        frame_info.sfc <= sfc_q;
        frame_info.sfc_ok <= sfc_ok_q;
        frame_info.ponid <= hec_field;
        frame_info.ponid_ok <= hec_ok;
      end
      events.sfc_hec_fail <= commit && !sfc_ok_q;
      events.sfc_jump <= commit && sfc_jump;
      events.ponid_hec_fail <= commit && !hec_ok;
      events.ponid_change <= commit && ponid_change;
    end
  end

  assign status.last_sfc = last_sfc_q;
  assign status.ponid = ponid_q;
  assign status.ponid_known = ponid_known_q;

  // word delay

  logic [DELAY-2:0][W-1:0] data_q;
  hbl_ds_side_t [DELAY-2:0] side_q;
  hbl_ds_side_t tail;
  hbl_ds_side_t tail_marked;
  logic payload_start;
  logic payload_word;
  logic discard_q;
  logic discard_now;

  always_ff @(posedge clk) begin
    data_q <= {data_q[DELAY-3:0], in_data};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_q <= '0;
    end else begin
      side_q <= {side_q[DELAY-3:0], in_side};
    end
  end

  // output stage, which takes the frame result at its first payload word

  assign tail = side_q[DELAY-2];
  assign payload_start = tail.valid && tail.first_cw && tail.cw_start;
  assign payload_word = tail.valid && !tail.psbd;
  assign discard_now = payload_start ? frame_discard_q : discard_q;

  always_comb begin
    tail_marked = tail;
    tail_marked.discard = tail.discard || (payload_word && discard_now);
  end

  always_ff @(posedge clk) begin
    out_data <= data_q[DELAY-2];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_side  <= '0;
      out_sfc   <= '0;
      discard_q <= 1'b0;
    end else begin
      out_side <= tail_marked;
      if (payload_start) begin
        out_sfc   <= frame_sfc_q;
        discard_q <= frame_discard_q;
      end
    end
  end

`ifndef SYNTHESIS
  logic result_ready_q;

  // a frame result is committed between two payload starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_ready_q <= 1'b0;
    end else if (commit) begin
      result_ready_q <= 1'b1;
    end else if (payload_start) begin
      result_ready_q <= 1'b0;
    end
  end

  ap_result_before_payload :
  assert property (@(posedge clk) disable iff (!rst_n) payload_start |-> result_ready_q)
  else $error("first payload word reached the output before its PSBd was decoded");

  ap_sof_is_psbd :
  assert property (@(posedge clk) disable iff (!rst_n) in_side.valid && in_side.sof |-> in_side.psbd)
  else $error("sof outside the PSBd");

  ap_psbd_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      psbd_word |-> word_index < INDEX_BITS'(PSBD_WORDS))
  else $error("PSBd longer than %0d words", PSBD_WORDS);

  ap_ponid_after_sfc :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> $past(
      hec_valid && (hec_tag == HEC_TAG_SFC), STRUCT_WORDS
  ))
  else $error("PON-ID decoded without its SFC");

  ap_events_with_frame :
  assert property (@(posedge clk) disable iff (!rst_n) (events != '0) |-> frame_info.valid)
  else $error("PSBd event without a frame result");

  ap_sfc_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !payload_start |=> $stable(out_sfc))
  else $error("out_sfc changed inside a frame");

  ap_single_info :
  assert property (@(posedge clk) disable iff (!rst_n) frame_info.valid |=> !frame_info.valid)
  else $error("two frame results in a row");
`endif

endmodule

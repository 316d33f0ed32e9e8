module hbl_xgtc_regs_apb #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    parameter type req_t = hbl_xgtc_regs_pkg::hbl_xgtc_regs_req_t,
    parameter type rsp_t = hbl_xgtc_regs_pkg::hbl_xgtc_regs_rsp_t,
    parameter int unsigned TIMEOUT_CYCLES = 64,
    parameter int unsigned SETTLE_BEATS = 5
) (
    input  logic                                    pclk,
    input  logic                                    rst_n,
    input  logic                                    cdc_rst_n,
    input  logic                                    line_ready,
    // APB4
    input  logic [hbl_xgtc_regs_pkg::ADDR_BITS-1:0] paddr,
    input  logic                                    psel,
    input  logic                                    penable,
    input  logic                                    pwrite,
    input  logic [hbl_xgtc_regs_pkg::DATA_BITS-1:0] pwdata,
    input  logic [hbl_xgtc_regs_pkg::STRB_BITS-1:0] pstrb,
    output logic [hbl_xgtc_regs_pkg::DATA_BITS-1:0] prdata,
    output logic                                    pready,
    output logic                                    pslverr,
    // clock crossing
    output logic                                    cdc_req,
    output req_t                                    cdc_req_data,
    input  logic                                    cdc_ack,
    input  rsp_t                                    cdc_rsp,
    input  logic                                    cdc_beat
);

  import hbl_xgtc_regs_pkg::*;

  localparam int unsigned WAIT_BITS = $clog2(TIMEOUT_CYCLES);
  localparam int unsigned BEAT_BITS = $clog2(SETTLE_BEATS + 1);

  typedef enum logic [1:0] {
    CDC_IDLE,
    CDC_REQUEST,
    CDC_RELEASE
  } cdc_state_e;

  // synchronizers

  // the acknowledge reads as high until its synchronizer has filled, so the
  // front end never starts a request on a stale low after its own reset
  logic ack;
  logic beat;

  hbl_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_ack_sync (
      .clk  (pclk),
      .rst_n(rst_n),
      .d    (cdc_ack),
      .q    (ack)
  );

  hbl_sync #(
      .WIDTH(1)
  ) u_beat_sync (
      .clk  (pclk),
      .rst_n(rst_n),
      .d    (cdc_beat),
      .q    (beat)
  );

  // settling after an APB reset

  // a reset can cut a request short while it is still inside the line-side
  // synchronizer, where no acknowledge shows it. counting heartbeat edges
  // proves that the line clock has run long enough for such a request to be
  // taken and acknowledged, or lost, before the request data may change.
  // five edges, one of which may come from the synchronizer's reset value,
  // span at least thirteen line cycles, which covers the line side's
  // response pipeline with a cycle to spare.
  logic                 beat_q;
  logic [BEAT_BITS-1:0] beats;
  logic                 settled;

  always_ff @(posedge pclk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= 1'b0;
      beats  <= '0;
    end else begin
      beat_q <= beat;
      if (beat != beat_q && !settled) begin
        beats <= beats + 1'b1;
      end
    end
  end

  assign settled = (beats == BEAT_BITS'(SETTLE_BEATS));

  // address decode

  word_t word;
  logic  access;
  logic  strobe_ok;
  logic  apb_hit;
  logic  line_hit;

  assign word      = word_of(paddr);
  assign access    = psel && penable;
  assign strobe_ok = !pwrite || (pstrb == '1);
  assign apb_hit   = is_apb_register(word);
  assign line_hit  = is_line_register(Cfg, word);

  // line-domain access control

  cdc_state_e                 cdc_state;
  logic                       pending;
  logic       [WAIT_BITS-1:0] wait_count;
  logic                       cdc_ready;
  logic                       line_access;
  logic                       line_refused;
  logic                       line_served;
  logic                       issue;
  logic                       line_done;
  logic                       timed_out;

  assign cdc_ready = (cdc_state == CDC_IDLE) && !ack && settled;
  assign line_access = access && line_hit && strobe_ok;
  assign line_refused = line_access && (!line_ready || pending);
  assign line_served = line_access && !line_refused;
  assign issue = line_served && cdc_ready;
  assign line_done = line_served && (cdc_state == CDC_REQUEST) && ack;
  assign timed_out = line_served && !line_done && (wait_count == WAIT_BITS'(TIMEOUT_CYCLES - 1));

  // request side of the handshake
  always_ff @(posedge pclk or negedge cdc_rst_n) begin
    if (!cdc_rst_n) begin
      cdc_state  <= CDC_IDLE;
      cdc_req    <= 1'b0;
      pending    <= 1'b0;
      wait_count <= '0;
    end else begin
      unique case (cdc_state)
        CDC_IDLE: begin
          if (issue) begin
            cdc_state <= CDC_REQUEST;
            cdc_req   <= 1'b1;
          end
        end
        CDC_REQUEST: begin
          if (ack) begin
            cdc_state <= CDC_RELEASE;
            cdc_req   <= 1'b0;
          end
        end
        CDC_RELEASE: begin
          if (!ack) begin
            cdc_state <= CDC_IDLE;
          end
        end
        // only the unused fourth encoding reaches this arm
        /* verilator coverage_off */
        default: begin
          cdc_state <= CDC_IDLE;
          cdc_req   <= 1'b0;
        end
        /* verilator coverage_on */
      endcase

      if (timed_out) begin
        pending <= 1'b1;
      end else if (cdc_ready) begin
        pending <= 1'b0;
      end

      if (line_served && !line_done && !timed_out) begin
        wait_count <= wait_count + 1'b1;
      end else begin
        wait_count <= '0;
      end
    end
  end

  // held until the next issue; no reset, because an APB reset must not change
  // the data of a request that the line side may still take
  always_ff @(posedge pclk) begin
    if (issue) begin
      cdc_req_data.write <= pwrite;
      cdc_req_data.word  <= word;
      cdc_req_data.wdata <= pwdata;
    end
  end

  // CDC_STATUS
  logic  timeout_flag;
  logic  apb_write;
  data_t cdc_status;

  assign apb_write = access && apb_hit && pwrite && strobe_ok;

  always_ff @(posedge pclk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_flag <= 1'b0;
    end else if (timed_out) begin
      timeout_flag <= 1'b1;
    end else if (apb_write && (word == word_of(REG_CDC_STATUS)) && pwdata[CDC_TIMEOUT_BIT]) begin
      timeout_flag <= 1'b0;
    end
  end

  always_comb begin
    cdc_status                     = '0;
    cdc_status[CDC_LINE_RESET_BIT] = !line_ready;
    cdc_status[CDC_TIMEOUT_BIT]    = timeout_flag;
    cdc_status[CDC_PENDING_BIT]    = pending;
  end

  // response
  data_t apb_rdata;

  always_comb begin
    unique case (word)
      word_of(REG_ID):         apb_rdata = ID_VALUE;
      word_of(REG_BUILD):      apb_rdata = build_value(Cfg);
      word_of(REG_CDC_STATUS): apb_rdata = cdc_status;
      default:                 apb_rdata = '0;
    endcase
  end

  always_comb begin
    pready  = 1'b0;
    pslverr = 1'b0;
    prdata  = '0;
    if (access) begin
      if (!strobe_ok || !(apb_hit || line_hit)) begin
        pready  = 1'b1;
        pslverr = 1'b1;
      end else if (apb_hit) begin
        pready = 1'b1;
        if (!pwrite) begin
          prdata = apb_rdata;
        end
      end else if (line_refused || timed_out) begin
        pready  = 1'b1;
        pslverr = 1'b1;
      end else if (line_done) begin
        pready = 1'b1;
        if (!pwrite) begin
          prdata = cdc_rsp.rdata;
        end
      end
    end
  end

`ifndef SYNTHESIS
  ap_ready_in_access :
  assert property (@(posedge pclk) pready |-> psel && penable)
  else $error("pready outside an access phase");

  ap_error_with_ready :
  assert property (@(posedge pclk) pslverr |-> pready)
  else $error("pslverr without pready");

  ap_request_held :
  assert property (@(posedge pclk) disable iff (!cdc_rst_n) cdc_req && !ack |=> cdc_req)
  else $error("request dropped before its acknowledge");

  ap_request_after_release :
  assert property (@(posedge pclk) disable iff (!cdc_rst_n) !cdc_req ##1 cdc_req |-> $past(
      !ack && settled
  ))
  else $error("request raised while the line side is busy");

  ap_request_data_stable :
  assert property (@(posedge pclk) disable iff (!cdc_rst_n) cdc_req |=> $stable(cdc_req_data))
  else $error("request data changed while the request is up");

  ap_request_owned :
  assert property (@(posedge pclk) disable iff (!cdc_rst_n)
      cdc_state == CDC_REQUEST && !pending |-> line_served)
  else $error("a live request without its APB access");

  ap_one_in_flight :
  assert property (@(posedge pclk) disable iff (!cdc_rst_n) issue |-> cdc_state == CDC_IDLE)
  else $error("second access issued while one is in flight");

  ap_pending_busy :
  assert property (@(posedge pclk) disable iff (!cdc_rst_n) pending && cdc_ready |=> !pending)
  else $error("pending kept with the crossing idle");

  ap_access_bounded :
  assert property (@(posedge pclk) disable iff (!cdc_rst_n) $rose(
      line_served
  ) |-> ##[0:TIMEOUT_CYCLES-1] pready)
  else $error("line access not ended within its timeout");

  ap_settled_kept :
  assert property (@(posedge pclk) disable iff (!rst_n) settled |=> settled)
  else $error("settling repeated without a reset");
`endif

endmodule

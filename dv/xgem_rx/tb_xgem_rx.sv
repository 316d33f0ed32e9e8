module tb_xgem_rx;

  parameter int unsigned BUILD = hbl_pkg::HBL_BUILD_XGSPON_W64;

  localparam hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::build_cfg(BUILD);
  localparam int unsigned W = Cfg.width;
  localparam int unsigned LANES = W / 32;
  localparam int unsigned PORTS = Cfg.xgem_ports;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned EVENTS = 8;
  localparam string MODE_NAME = (Cfg.mode == hbl_pkg::HBL_XGSPON) ? "xgspon" : "xgpon";

  typedef hbl_xgtc_pkg::hbl_xgem_tuser_t tuser_t;

  // clock, reset, dut

  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  // the reset is asynchronous in the design and a disable condition in assertions
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  hbl_xgtc_pkg::hbl_xgtc_frame_t frame;
  hbl_xgtc_pkg::hbl_xgtc_pay_side_t pay_side;
  logic [W-1:0] pay_data;
  logic [LANES-1:0] pay_keep;
  logic [LANES-1:0] pay_errored;
  hbl_xgtc_pkg::hbl_port_entry_t [PORTS-1:0] port_table;
  logic m_tvalid;
  logic [W-1:0] m_tdata;
  logic [W/8-1:0] m_tkeep;
  logic m_tlast;
  tuser_t m_tuser;
  hbl_xgtc_pkg::hbl_key_type_e m_key_type;
  hbl_xgtc_pkg::hbl_xgem_rx_event_t events;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hbl_xgem_rx #(
      .Cfg(Cfg)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame      (frame),
      .pay_side   (pay_side),
      .pay_data   (pay_data),
      .pay_keep   (pay_keep),
      .pay_errored(pay_errored),
      .port_table (port_table),
      .m_tvalid   (m_tvalid),
      .m_tdata    (m_tdata),
      .m_tkeep    (m_tkeep),
      .m_tlast    (m_tlast),
      .m_tuser    (m_tuser),
      .m_key_type (m_key_type),
      .events     (events)
  );

  // files

  string dir;
  int stim_fd;
  int expect_fd;

  initial begin
    if (!$value$plusargs("vectors=%s", dir)) begin
      $fatal(1, "no +vectors=DIR given");
    end
    stim_fd   = $fopen($sformatf("%s/stim_%s_w%0d.txt", dir, MODE_NAME, W), "r");
    expect_fd = $fopen($sformatf("%s/expect_%s_w%0d.txt", dir, MODE_NAME, W), "r");
    if (stim_fd == 0 || expect_fd == 0) begin
      $fatal(1, "cannot open the %s vectors for W = %0d in %s", MODE_NAME, W, dir);
    end
  end

  // generator slots spread over the table, the last entry included
  function automatic int unsigned slot_index(int unsigned slot);
    return slot * (PORTS / SLOTS) + ((slot % 2 == 1) ? PORTS / SLOTS - 1 : 0);
  endfunction

  // stimulus

  bit stim_done;
  int beats_sent;
  int frames_sent;

  task automatic idle_inputs();
    frame = '0;
    pay_side = '0;
    pay_data = {W / 32{$urandom}};
    pay_keep = LANES'($urandom);
    pay_errored = LANES'($urandom);
  endtask

  initial begin
    string kind;
    int status;
    logic [63:0] value[7];
    stim_done = 1'b0;
    beats_sent = 0;
    frames_sent = 0;
    rst_n = 1'b0;
    idle_inputs();
    for (int i = 0; i < PORTS; i++) begin
      port_table[i].valid = 1'b0;
      port_table[i].port_id = 16'($urandom);
      port_table[i].omci = 1'($urandom);
      port_table[i].key_type = hbl_xgtc_pkg::hbl_key_type_e'($urandom);
    end
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    forever begin
      status = $fscanf(stim_fd, "%s", kind);
      if (status != 1) begin
        $fatal(1, "stimulus ends without E");
      end
      if (kind == "E") begin
        break;
      end else if (kind == "T") begin
        status =
            $fscanf(stim_fd, "%d %d %h %d %d", value[0], value[1], value[2], value[3], value[4]);
        if (status != 5) $fatal(1, "bad T line");
        port_table[slot_index(int'(value[0]))].valid = value[1][0];
        port_table[slot_index(int'(value[0]))].port_id = value[2][15:0];
        port_table[slot_index(int'(value[0]))].omci = value[3][0];
        port_table[slot_index(int'(value[0]))].key_type =
            hbl_xgtc_pkg::hbl_key_type_e'(value[4][1:0]);
      end else if (kind == "I") begin
        status = $fscanf(stim_fd, "%d", value[0]);
        if (status != 1) $fatal(1, "bad I line");
        repeat (int'(value[0])) begin
          @(posedge clk);
          #1 idle_inputs();
        end
      end else if (kind == "F") begin
        status = $fscanf(stim_fd, "%h %h %h", value[0], value[1], value[2]);
        if (status != 3) $fatal(1, "bad F line");
        frame.valid = 1'b1;
        frame.sfc = value[0][hbl_pkg::SFC_BITS-1:0];
        frame.bwmap_len = value[1][hbl_xgtc_pkg::BWMAP_LEN_BITS-1:0];
        frame.ploam_count = value[2][hbl_xgtc_pkg::PLOAM_COUNT_BITS-1:0];
        frames_sent++;
        @(posedge clk);
        #1 idle_inputs();
      end else if (kind == "C") begin
        status = $fscanf(
            stim_fd,
            "%d %d %d %h %h %h %h",
            value[0],
            value[1],
            value[2],
            value[3],
            value[4],
            value[5],
            value[6]
        );
        if (status != 7) $fatal(1, "bad C line");
        pay_side.valid = 1'b1;
        pay_side.first = value[0][0];
        pay_side.last = value[1][0];
        pay_side.truncated = value[2][0];
        pay_side.start_word = value[3][hbl_xgtc_pkg::XGTC_WORD_BITS-1:0];
        pay_keep = value[4][LANES-1:0];
        pay_errored = value[5][LANES-1:0];
        pay_data = value[6][W-1:0];
        beats_sent++;
        @(posedge clk);
        #1 idle_inputs();
      end else begin
        $fatal(1, "unknown stimulus line %s", kind);
      end
    end
    stim_done = 1'b1;
  end

  // checker

  int beats_checked;
  int packets_checked;
  int event_count[EVENTS];
  bit expect_done;

  function automatic logic [EVENTS-1:0] event_bits(hbl_xgtc_pkg::hbl_xgem_rx_event_t e);
    return {
      e.frame_delivered,
      e.frame_errored,
      e.frame_idle,
      e.frame_other_port,
      e.hdr_corrected,
      e.loss_hec,
      e.loss_errored,
      e.loss_pli
    };
  endfunction

  initial begin
    string kind;
    int status;
    logic [63:0] value[12];
    tuser_t expected;
    beats_checked = 0;
    packets_checked = 0;
    expect_done = 1'b0;
    for (int i = 0; i < EVENTS; i++) event_count[i] = 0;
    forever begin
      @(negedge clk);
      if (rst_n) begin
        logic [EVENTS-1:0] bits;
        bits = event_bits(events);
        for (int i = 0; i < EVENTS; i++) begin
          if (bits[EVENTS-1-i]) event_count[i]++;
        end
      end
      if (rst_n && m_tvalid) begin
        status = $fscanf(expect_fd, "%s", kind);
        if (status != 1 || kind != "B") begin
          $fatal(1, "beat %0d: unexpected beat (port %04h, word %0d)", beats_checked,
                 m_tuser.port_id, m_tuser.hdr_word);
        end
        status = $fscanf(
            expect_fd,
            "%h %h %d %h %h %h %d %d %d %h %h %d",
            value[0],
            value[1],
            value[2],
            value[3],
            value[4],
            value[5],
            value[6],
            value[7],
            value[8],
            value[9],
            value[10],
            value[11]
        );
        if (status != 12) $fatal(1, "bad B line");
        expected.port_id = value[3][15:0];
        expected.key_index = value[4][1:0];
        expected.options = value[5][17:0];
        expected.lf = value[6][0];
        expected.omci = value[7][0];
        expected.errored = value[8][0];
        expected.sfc = value[9][hbl_pkg::SFC_BITS-1:0];
        expected.hdr_word = value[10][15:0];
        if (m_tdata !== value[0][W-1:0] || m_tkeep !== value[1][W/8-1:0] ||
            m_tlast !== value[2][0] || m_tuser !== expected || m_key_type !== value[11][1:0]) begin
          $display("beat %0d: got data %h keep %h last %b user %h key type %0d", beats_checked,
                   m_tdata, m_tkeep, m_tlast, m_tuser, m_key_type);
          $display("beat %0d: exp data %h keep %h last %b user %h key type %0d", beats_checked,
                   value[0][W-1:0], value[1][W/8-1:0], value[2][0], expected, value[11][1:0]);
          $fatal(1, "beat %0d differs (header word %0d, SFC %0h)", beats_checked,
                 expected.hdr_word, expected.sfc);
        end
        beats_checked++;
        if (m_tlast) packets_checked++;
      end
    end
  end

  // how hard the output queue was driven

  int queue_peak;
  int double_beats;

  initial begin
    queue_peak   = 0;
    double_beats = 0;
    forever begin
      @(negedge clk);
      if (int'(u_dut.fifo_count_q) > queue_peak) queue_peak = int'(u_dut.fifo_count_q);
      if (u_dut.second_valid) double_beats++;
    end
  end

  // end

  initial begin
    string kind;
    int status;
    int expected_count[EVENTS];
    static
    string
    names[EVENTS] = '{
        "delivered",
        "errored",
        "idle",
        "other port",
        "corrected",
        "loss hec",
        "loss errored",
        "loss pli"
    };
    wait (stim_done);
    repeat (32) @(posedge clk);
    @(negedge clk);
    status = $fscanf(expect_fd, "%s", kind);
    if (status != 1 || kind != "N") begin
      $fatal(1, "expected beats missing after beat %0d", beats_checked);
    end
    status = $fscanf(
        expect_fd,
        "%d %d %d %d %d %d %d %d",
        expected_count[0],
        expected_count[1],
        expected_count[2],
        expected_count[3],
        expected_count[4],
        expected_count[5],
        expected_count[6],
        expected_count[7]
    );
    if (status != EVENTS) $fatal(1, "bad N line");
    for (int i = 0; i < EVENTS; i++) begin
      $display("xgem_rx: %-12s %0d", names[i], event_count[i]);
      if (event_count[i] != expected_count[i]) begin
        $fatal(1, "%s events: %0d, expected %0d", names[i], event_count[i], expected_count[i]);
      end
    end
    if (packets_checked != expected_count[0]) begin
      $fatal(1, "%0d packets, expected %0d", packets_checked, expected_count[0]);
    end
    $display("xgem_rx: %s, W = %0d, %0d ports, %0d frames, %0d beats in, %0d beats out", MODE_NAME,
             W, PORTS, frames_sent, beats_sent, beats_checked);
    $display("xgem_rx: %0d cycles with two beats out of the packing, queue peak %0d", double_beats,
             queue_peak);
    $display("PASS tb_xgem_rx");
    $finish;
  end

endmodule

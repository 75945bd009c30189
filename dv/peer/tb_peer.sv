// =============================================================================
// tb_peer.sv : One link end against the flit-level peer
// =============================================================================

module tb_peer;

  import pyl_pkg::*;
  import pyl_tb_fec_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam realtime     CLK_PERIOD         = 3ns;
  localparam int unsigned RESET_CYCLES       = 10;
  localparam int unsigned BRING_UP_LIMIT     = 20000;
  localparam int unsigned DRAIN_LIMIT        = 40000;

  // Register map
  localparam logic [11:0] REG_ID             = 12'h000;
  localparam logic [11:0] REG_CTRL           = 12'h004;
  localparam logic [11:0] REG_STATUS         = 12'h008;
  localparam logic [11:0] REG_IRQ_STATUS     = 12'h00c;
  localparam logic [11:0] REG_IRQ_ENABLE     = 12'h010;
  localparam logic [11:0] REG_REPLAY_TIMEOUT = 12'h01c;
  localparam logic [11:0] REG_CREDIT_TIMEOUT = 12'h030;
  localparam logic [11:0] REG_COUNTERS       = 12'h100;

  // Counters
  localparam int unsigned CNT_FEC_CORR0      = 0;
  localparam int unsigned CNT_FEC_UNCORR     = 3;
  localparam int unsigned CNT_CRC_FAIL       = 4;
  localparam int unsigned CNT_DUP            = 6;
  localparam int unsigned CNT_PROTO_DROP     = 7;
  localparam int unsigned CNT_ACK_BAD        = 8;
  localparam int unsigned CNT_TX_PAYLOAD     = 11;
  localparam int unsigned CNT_TX_REPLAY      = 14;
  localparam int unsigned CNT_RX_PAYLOAD     = 15;
  localparam int unsigned CNT_REPLAY_TIMEOUT = 18;
  localparam int unsigned CNT_RETRAIN        = 19;
  localparam int unsigned CNT_PEER_RESET     = 20;
  localparam int unsigned CNT_CREDIT_REQ     = 22;
  localparam int unsigned CNT_LINK_UP        = 23;

  // Interrupt bits
  localparam int unsigned IRQ_LINK_UP        = 0;
  localparam int unsigned IRQ_PEER_RESET     = 1;
  localparam int unsigned IRQ_RETRAIN        = 2;
  localparam int unsigned IRQ_PROTO_ERR      = 4;

  // Assumed reaction bounds, in cycles at x8
  localparam int unsigned NAK_REACTION       = 32;
  localparam int unsigned ACK_REACTION       = int'(DEF_ACK_CYCLES) + 16;
  localparam int unsigned TIMER_SLACK        = 48;

  // ===========================================================================
  // DUT signals
  // ===========================================================================
  logic                         clk;
  logic                         rst_n;

  logic [AXIS_DATA_W-1:0]       s_axis_tdata;
  logic [AXIS_KEEP_W-1:0]       s_axis_tkeep;
  logic [AXIS_TX_USER_W-1:0]    s_axis_tuser;
  logic                         s_axis_tlast;
  logic                         s_axis_tvalid;
  logic                         s_axis_tready;

  logic [AXIS_DATA_W-1:0]       m_axis_tdata;
  logic [AXIS_KEEP_W-1:0]       m_axis_tkeep;
  logic [AXIS_RX_USER_W-1:0]    m_axis_tuser;
  logic                         m_axis_tlast;
  logic                         m_axis_tvalid;
  logic                         m_axis_tready;

  logic [APB_ADDR_W-1:0]        paddr;
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic [APB_DATA_W-1:0]        pwdata;
  logic [APB_STRB_W-1:0]        pstrb;
  logic [2:0]                   pprot;
  logic [APB_DATA_W-1:0]        prdata;
  logic                         pready;
  logic                         pslverr;
  logic                         irq;

  logic [LANES-1:0][LANE_W-1:0] phy_tx_data;
  lane_mask_t                   phy_tx_valid;
  logic [LANES-1:0][LANE_W-1:0] phy_rx_data;
  lane_mask_t                   phy_rx_valid;
  lane_mask_t                   phy_lane_en;
  lane_mask_t                   phy_lane_ready;
  logic                         phy_eidle_req;
  logic                         phy_eidle_ack;

  // ===========================================================================
  // DUT and peer
  // ===========================================================================
  pyl_link u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .s_axis_tdata_i   (s_axis_tdata),
    .s_axis_tkeep_i   (s_axis_tkeep),
    .s_axis_tuser_i   (s_axis_tuser),
    .s_axis_tlast_i   (s_axis_tlast),
    .s_axis_tvalid_i  (s_axis_tvalid),
    .s_axis_tready_o  (s_axis_tready),
    .m_axis_tdata_o   (m_axis_tdata),
    .m_axis_tkeep_o   (m_axis_tkeep),
    .m_axis_tuser_o   (m_axis_tuser),
    .m_axis_tlast_o   (m_axis_tlast),
    .m_axis_tvalid_o  (m_axis_tvalid),
    .m_axis_tready_i  (m_axis_tready),
    .paddr_i          (paddr),
    .psel_i           (psel),
    .penable_i        (penable),
    .pwrite_i         (pwrite),
    .pwdata_i         (pwdata),
    .pstrb_i          (pstrb),
    .pprot_i          (pprot),
    .prdata_o         (prdata),
    .pready_o         (pready),
    .pslverr_o        (pslverr),
    .irq_o            (irq),
    .phy_tx_data_o    (phy_tx_data),
    .phy_tx_valid_o   (phy_tx_valid),
    .phy_rx_data_i    (phy_rx_data),
    .phy_rx_valid_i   (phy_rx_valid),
    .phy_lane_en_o    (phy_lane_en),
    .phy_lane_ready_i (phy_lane_ready),
    .phy_eidle_req_o  (phy_eidle_req),
    .phy_eidle_ack_i  (phy_eidle_ack)
  );

  pyl_tb_peer u_peer (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .phy_tx_data_i    (phy_tx_data),
    .phy_tx_valid_i   (phy_tx_valid),
    .phy_rx_data_o    (phy_rx_data),
    .phy_rx_valid_o   (phy_rx_valid),
    .phy_lane_en_i    (phy_lane_en),
    .phy_lane_ready_o (phy_lane_ready),
    .phy_eidle_req_i  (phy_eidle_req),
    .phy_eidle_ack_o  (phy_eidle_ack)
  );

  // ===========================================================================
  // Clock, run control and checks
  // ===========================================================================
  string       test_name;
  string       test_kind;
  int unsigned seed;
  int unsigned watchdog;
  logic [63:0] cycle;
  logic [31:0] rand_state;
  int unsigned tb_errors;
  string       tb_first_error;
  int unsigned waited;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog) fail($sformatf("watchdog expired after %0d cycles", watchdog));
  end

  function automatic void tb_error(string text);
    if (tb_errors == 0) tb_first_error = text;
    tb_errors++;
    if (tb_errors <= 10) $display("tb: cycle %0d: %s", cycle, text);
  endfunction

  // Blocks after $finish, because the calling process would otherwise run on
  task automatic fail(string reason);
    if (u_peer.errors != 0) reason = {reason, " (first peer error: ", u_peer.first_error, ")"};
    else if (tb_errors != 0) reason = {reason, " (first error: ", tb_first_error, ")"};
    $display("FAIL %s: %s", test_name, reason);
    $finish;
    forever @(posedge clk);
  endtask

  function automatic logic [31:0] rand32();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 17;
    rand_state ^= rand_state << 5;
    return rand_state;
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + rand32() % (high - low + 1);
  endfunction

  function automatic int unsigned seq_dist(seq_t to, seq_t from);
    seq_t diff;
    diff = to - from;
    return int'(diff);
  endfunction

  // Waits on a condition with a cycle limit
  `define WAIT_UNTIL(cond, limit, what) \
    waited = 0; \
    while (!(cond)) begin \
      @(posedge clk); \
      waited++; \
      if (waited > (limit)) fail($sformatf("timed out after %0d cycles waiting for %s", \
                                           waited, what)); \
    end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // ===========================================================================
  // AXI4-Stream source
  // ===========================================================================
  typedef struct packed {
    logic              last;
    logic              start;
    logic [SLOT_W-1:0] data;
  } src_slot_t;

  src_slot_t                 src_queue[$];
  int unsigned               src_valid_pct;
  bit                        src_random_size;
  logic                      src_pending;
  logic [AXIS_DATA_W-1:0]    src_data;
  logic [AXIS_KEEP_W-1:0]    src_keep;
  logic [AXIS_TX_USER_W-1:0] src_user;
  logic                      src_last;
  int unsigned               src_slots_sent;

  function automatic void make_message(int unsigned length, output logic [SLOT_W-1:0] slots[$]);
    logic [SLOT_W-1:0] slot;
    slots.delete();
    for (int unsigned k = 0; k < length; k++) begin
      slot = {rand32(), rand32(), rand32(), rand32()};
      if (k == 0) slot[3:0] = 4'(length - 1);
      slots.push_back(slot);
    end
  endfunction

  function automatic void send_to_dut(int unsigned length);
    logic [SLOT_W-1:0] slots[$];
    make_message(length, slots);
    foreach (slots[k]) src_queue.push_back({k == int'(length) - 1, k == 0, slots[k]});
    u_peer.expect_message(slots);
  endfunction

  function automatic void send_to_peer(int unsigned length);
    logic [SLOT_W-1:0] slots[$];
    make_message(length, slots);
    u_peer.send_message(slots);
  endfunction

  always @(posedge clk) begin
    int unsigned count;
    src_slot_t   slot;
    if (!rst_n) begin
      src_pending = 1'b0;
    end else begin
      if (src_pending && s_axis_tready) begin
        src_pending = 1'b0;
        src_slots_sent += $countones(src_keep) / SLOT_BYTES;
      end
      if (!src_pending && src_queue.size() > 0 && rand32() % 100 < src_valid_pct) begin
        count = src_random_size ? rand_range(1, BEAT_SLOTS) : BEAT_SLOTS;
        if (count > src_queue.size()) count = src_queue.size();
        src_data = 'x;
        src_keep = '0;
        src_user = '0;
        src_last = 1'b0;
        for (int unsigned s = 0; s < count; s++) begin
          slot                     = src_queue.pop_front();
          src_data[SLOT_W*s+:SLOT_W] = slot.data;
          src_keep[SLOT_BYTES*s+:SLOT_BYTES] = '1;
          src_user[s]              = slot.start;
          src_last                 = slot.last;
        end
        src_pending = 1'b1;
      end
    end
  end

  always @(negedge clk) begin
    s_axis_tvalid <= src_pending;
    s_axis_tdata  <= src_data;
    s_axis_tkeep  <= src_keep;
    s_axis_tuser  <= src_user;
    s_axis_tlast  <= src_last;
  end

  // ===========================================================================
  // AXI4-Stream sink and checker
  // ===========================================================================
  int unsigned                sink_ready_pct;
  logic                       sink_ready;
  int unsigned                sink_msg_left;
  int unsigned                sink_slots;
  int unsigned                sink_aborts;
  logic                       sink_held;
  logic [AXIS_DATA_W-1:0]     sink_held_data;
  logic [AXIS_KEEP_W-1:0]     sink_held_keep;
  logic [AXIS_RX_USER_W-1:0]  sink_held_user;
  logic                       sink_held_last;

  function automatic void sink_slot(logic [SLOT_W-1:0] data, logic start);
    if (start != (sink_msg_left == 0))
      tb_error($sformatf("receive start mark %0b with %0d slots of a message left", start,
                         sink_msg_left));
    if (start) sink_msg_left = int'(data[3:0]) + 1;

    // Old-session messages may be lost across a restart
    while (u_peer.out_expect.size() > 0 && u_peer.out_expect[0].epoch != u_peer.out_epoch &&
           (u_peer.out_expect[0].data !== data || u_peer.out_expect[0].start != start))
      void'(u_peer.out_expect.pop_front());
    if (u_peer.out_expect.size() == 0) begin
      tb_error("receive slot that the peer never sent");
    end else begin
      if (u_peer.out_expect[0].data !== data || u_peer.out_expect[0].start != start)
        tb_error($sformatf("receive slot %0d differs from the sent slot", sink_slots));
      void'(u_peer.out_expect.pop_front());
    end
    sink_msg_left--;
    sink_slots++;
  endfunction

  function automatic void sink_beat();
    int unsigned kept;
    kept = 0;
    for (int unsigned s = 0; s < BEAT_SLOTS; s++) begin
      if (m_axis_tkeep[SLOT_BYTES*s+:SLOT_BYTES] == '1 && kept == s) kept++;
      else if (m_axis_tkeep[SLOT_BYTES*s+:SLOT_BYTES] != '0)
        tb_error($sformatf("receive TKEEP %h is not a prefix of whole slots", m_axis_tkeep));
    end

    // Abort beat
    if (m_axis_tuser[AXIS_ABORT_BIT]) begin
      if (kept != 0 || !m_axis_tlast || m_axis_tuser[BEAT_SLOTS-1:0] != '0)
        tb_error("abort beat with slots, start marks or without TLAST");
      if (sink_msg_left == 0) tb_error("abort beat with no message in progress");
      while (u_peer.out_expect.size() > 0 && u_peer.out_expect[0].epoch != u_peer.out_epoch)
        void'(u_peer.out_expect.pop_front());
      sink_msg_left = 0;
      sink_aborts++;
      return;
    end

    if (kept == 0) tb_error("receive beat without slots");
    for (int unsigned s = 0; s < kept; s++)
      sink_slot(m_axis_tdata[SLOT_W*s+:SLOT_W], m_axis_tuser[s]);
    for (int unsigned s = kept; s < BEAT_SLOTS; s++)
      if (m_axis_tuser[s]) tb_error("start mark on a slot that is not kept");
    if (m_axis_tlast != (sink_msg_left == 0))
      tb_error($sformatf("receive TLAST %0b with %0d slots of a message left", m_axis_tlast,
                         sink_msg_left));
  endfunction

  always @(posedge clk) begin
    if (rst_n && sink_held && (!m_axis_tvalid || m_axis_tdata !== sink_held_data ||
        m_axis_tkeep !== sink_held_keep || m_axis_tuser !== sink_held_user ||
        m_axis_tlast !== sink_held_last))
      tb_error("receive beat changed or withdrawn before TREADY");
    sink_held = 1'b0;
    if (rst_n && m_axis_tvalid) begin
      if (m_axis_tready) begin
        sink_beat();
      end else begin
        sink_held      = 1'b1;
        sink_held_data = m_axis_tdata;
        sink_held_keep = m_axis_tkeep;
        sink_held_user = m_axis_tuser;
        sink_held_last = m_axis_tlast;
      end
    end
    sink_ready = rand32() % 100 < sink_ready_pct;
  end

  always @(negedge clk) m_axis_tready <= sink_ready;

  // ===========================================================================
  // APB driver
  // ===========================================================================
  logic                  apb_done;
  logic [APB_DATA_W-1:0] apb_rdata;
  logic                  apb_slverr;

  always @(posedge clk) begin
    if (psel && penable && pready && !apb_done) begin
      apb_done   = 1'b1;
      apb_rdata  = prdata;
      apb_slverr = pslverr;
    end
  end

  task automatic apb_access(input logic write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] wdata,
                            output logic [APB_DATA_W-1:0] rdata);
    @(negedge clk);
    psel     = 1'b1;
    penable  = 1'b0;
    pwrite   = write;
    paddr    = addr;
    pwdata   = wdata;
    pstrb    = '1;
    apb_done = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    `WAIT_UNTIL(apb_done, 64, "PREADY")
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    rdata   = apb_rdata;
    if (apb_slverr) fail($sformatf("PSLVERR on access to %h", addr));
  endtask

  task automatic apb_write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
    logic [APB_DATA_W-1:0] unused;
    apb_access(1'b1, addr, data, unused);
  endtask

  task automatic apb_read(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    apb_access(1'b0, addr, '0, data);
  endtask

  task automatic read_counter(int unsigned index, output int unsigned value);
    logic [APB_DATA_W-1:0] data;
    apb_read(REG_COUNTERS + 12'(4 * index), data);
    value = data;
  endtask

  task automatic dump_counters();
    int unsigned           value;
    logic [APB_DATA_W-1:0] data;
    string                 line;
    line = "";
    for (int unsigned k = 0; k < 24; k++) begin
      read_counter(k, value);
      line = {line, $sformatf(" %0d:%0d", k, value)};
    end
    apb_read(REG_STATUS, data);
    $display("%s: counters%s, status %h", test_name, line, data);
  endtask

  task automatic expect_counter(int unsigned index, int unsigned low, int unsigned high,
                                string name);
    int unsigned value;
    read_counter(index, value);
    if (value < low || value > high) begin
      if (low == high) fail($sformatf("counter %s is %0d, expected %0d", name, value, low));
      else fail($sformatf("counter %s is %0d, expected %0d to %0d", name, value, low, high));
    end
  endtask

  task automatic expect_irq(int unsigned bit_index, string name);
    logic [APB_DATA_W-1:0] data;
    apb_read(REG_IRQ_STATUS, data);
    if (!data[bit_index]) fail($sformatf("interrupt status %s not set (%h)", name, data));
  endtask

  // ===========================================================================
  // Test steps
  // ===========================================================================
  logic [APB_DATA_W-1:0] cfg_replay_timeout;
  logic [APB_DATA_W-1:0] cfg_credit_timeout;

  task automatic wait_link_up();
    logic [APB_DATA_W-1:0] status;
    logic [63:0]           start;
    start = cycle;
    forever begin
      apb_read(REG_STATUS, status);
      if (status[2:0] == LINK_UP && u_peer.is_up() && u_peer.tx_lanes == 8) break;
      wait_cycles(32);
      if (cycle - start > BRING_UP_LIMIT) begin
        dump_counters();
        fail($sformatf("link not up after %0d cycles (state %0d, width %0d, peer up %0b)",
                       cycle - start, status[2:0], status[5:4], u_peer.is_up()));
      end
    end
  endtask

  task automatic bring_up();
    logic [APB_DATA_W-1:0] id;
    rst_n = 1'b0;
    wait_cycles(RESET_CYCLES);
    @(negedge clk);
    rst_n = 1'b1;

    // Standby off, x8, every interrupt enabled
    apb_read(REG_ID, id);
    if (id != 32'h504c_4c01) fail($sformatf("ID register reads %h", id));
    apb_write(REG_CTRL, 32'h0000_0002);
    apb_write(REG_IRQ_ENABLE, 32'h0000_007f);
    if (cfg_replay_timeout != 0) apb_write(REG_REPLAY_TIMEOUT, cfg_replay_timeout);
    if (cfg_credit_timeout != 0) apb_write(REG_CREDIT_TIMEOUT, cfg_credit_timeout);
    wait_link_up();
  endtask

  function automatic bit drained();
    return src_queue.size() == 0 && !src_pending && u_peer.rx_expect.size() == 0 &&
        u_peer.out_expect.size() == 0 && u_peer.tx_idle();
  endfunction

  task automatic drain();
    `WAIT_UNTIL(drained(), DRAIN_LIMIT, $sformatf(
                "delivery (%0d slots to the peer, %0d to the DUT receive port outstanding)",
                u_peer.rx_expect.size(), u_peer.out_expect.size()))
    wait_cycles(200);
  endtask

  task automatic finish_test(string note = "");
    drain();
    expect_counter(CNT_ACK_BAD, 0, 0, "ACK_BAD");
    if (u_peer.errors != 0) fail(u_peer.first_error);
    if (tb_errors != 0) fail(tb_first_error);
    if (note != "") $display("%s: %s", test_name, note);
    $display("PASS %s", test_name);
    $finish;
  endtask

  function automatic int unsigned dut_flits_after(logic [63:0] from_cycle, logic [63:0] to_cycle,
                                                  flit_type_e ftype, bit only_new);
    int unsigned count;
    count = 0;
    foreach (u_peer.dut_log[i]) begin
      if (u_peer.dut_log[i].start_cycle > from_cycle && u_peer.dut_log[i].start_cycle <= to_cycle &&
          u_peer.dut_log[i].hdr.ftype == ftype && (!only_new || u_peer.dut_log[i].is_new))
        count++;
    end
    return count;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_link_up();
    logic [APB_DATA_W-1:0] status;
    logic [63:0]           up_at;
    int unsigned           late_inits;
    bring_up();
    up_at = cycle;
    expect_counter(CNT_LINK_UP, 1, 1, "LINK_UP");
    expect_irq(IRQ_LINK_UP, "LINK_UP");
    if (u_peer.dut_init_count == 0) fail("no init flit seen from the DUT");
    wait_cycles(3000);
    late_inits = dut_flits_after(up_at, cycle, FLIT_INIT, 1'b0);
    if (late_inits != 0) fail($sformatf("%0d init flits after link-up", late_inits));

    // The acknowledged width is in force on an idle link
    apb_read(REG_STATUS, status);
    if (status[5:4] != WIDTH_X8)
      fail($sformatf("transmit width %0d, not x8, 3000 cycles after ACK_X8 (status %h)",
                     status[5:4], status));
    finish_test($sformatf("%0d init flits before link-up", u_peer.dut_init_count));
  endtask

  task automatic test_msg_each_way();
    int unsigned payload_flits;
    bring_up();
    src_random_size = 1'b1;
    sink_ready_pct  = 70;

    // One symbol error in every codeword of one flit
    u_peer.correctable_payload(u_peer.tx_next + 2);
    for (int i = 0; i < 40; i++) begin
      send_to_dut(rand_range(1, MSG_MAX_SLOTS));
      send_to_peer(rand_range(1, MSG_MAX_SLOTS));
    end
    drain();

    payload_flits = 0;
    foreach (u_peer.dut_log[i]) if (u_peer.dut_log[i].hdr.ftype == FLIT_PAYLOAD) payload_flits++;
    expect_counter(CNT_TX_PAYLOAD, payload_flits, payload_flits, "TX_PAYLOAD");
    expect_counter(CNT_RX_PAYLOAD, u_peer.tx_new_total, u_peer.tx_new_total, "RX_PAYLOAD");
    for (int unsigned cw = 0; cw < 3; cw++)
      expect_counter(CNT_FEC_CORR0 + cw, 1, 1, $sformatf("FEC_CORR%0d", cw));
    expect_counter(CNT_TX_REPLAY, 0, 0, "TX_REPLAY");
    expect_counter(CNT_FEC_UNCORR, 0, 0, "FEC_UNCORR");
    expect_counter(CNT_CRC_FAIL, 0, 0, "CRC_FAIL");
    finish_test();
  endtask

  task automatic test_nak_retransmit();
    seq_t        target;
    logic [63:0] nak_end;
    logic [63:0] replay_start;
    int unsigned between;
    bring_up();
    target = u_peer.dut_wire_next + 5;
    u_peer.discard_rx(target, 1);
    for (int i = 0; i < 120; i++) send_to_dut(rand_range(1, MSG_MAX_SLOTS));
    drain();

    if (!u_peer.dut_sent.exists(int'(target)) || u_peer.dut_sent[int'(target)] != 2)
      fail($sformatf("flit %0d sent %0d times, expected 2", target,
                     u_peer.dut_sent.exists(int'(target)) ? u_peer.dut_sent[int'(target)] : 0));
    expect_counter(CNT_TX_REPLAY, 1, 1, "TX_REPLAY");

    // First NAK header for the flit and the retransmission that follows it
    nak_end = '0;
    foreach (u_peer.peer_log[i]) begin
      if (nak_end == 0 && u_peer.peer_log[i].hdr.nak != 0 &&
          seq_t'(u_peer.peer_log[i].hdr.ack + u_peer.peer_log[i].hdr.nak) == target)
        nak_end = u_peer.peer_log[i].end_cycle;
    end
    if (nak_end == 0) fail($sformatf("peer never sent a NAK for flit %0d", target));
    replay_start = '0;
    foreach (u_peer.dut_log[i]) begin
      if (replay_start == 0 && u_peer.dut_log[i].hdr.ftype == FLIT_PAYLOAD &&
          u_peer.dut_log[i].hdr.seq == target && !u_peer.dut_log[i].is_new)
        replay_start = u_peer.dut_log[i].start_cycle;
    end
    if (replay_start < nak_end)
      fail($sformatf("flit %0d retransmitted at cycle %0d before the NAK at %0d", target,
                     replay_start, nak_end));
    if (replay_start - nak_end > NAK_REACTION)
      fail($sformatf("retransmission started %0d cycles after the NAK", replay_start - nak_end));
    between = dut_flits_after(nak_end, replay_start - 1, FLIT_PAYLOAD, 1'b1);
    finish_test($sformatf("retransmission %0d cycles after the NAK, %0d new flits between",
                          replay_start - nak_end, between));
  endtask

  task automatic test_replay_timeout();
    logic [63:0] first_start;
    logic [63:0] replay_start;
    seq_t        oldest;
    seq_t        replayed[$];
    int unsigned replays;
    cfg_replay_timeout = 300;
    bring_up();
    u_peer.ack_hold = 1'b1;
    oldest = u_peer.dut_wire_next;
    for (int i = 0; i < 3; i++) send_to_dut(MSG_MAX_SLOTS);
    wait_cycles(800);

    first_start  = '0;
    replay_start = '0;
    foreach (u_peer.dut_log[i]) begin
      if (u_peer.dut_log[i].hdr.ftype != FLIT_PAYLOAD) continue;
      if (first_start == 0 && u_peer.dut_log[i].hdr.seq == oldest && u_peer.dut_log[i].is_new)
        first_start = u_peer.dut_log[i].start_cycle;
      if (!u_peer.dut_log[i].is_new) begin
        if (replay_start == 0) replay_start = u_peer.dut_log[i].start_cycle;
        replayed.push_back(u_peer.dut_log[i].hdr.seq);
      end
    end
    if (first_start == 0) fail("DUT sent no payload flit");
    if (replayed.size() == 0) fail("no retransmission within 800 cycles with ACKs withheld");
    foreach (replayed[i])
      if (replayed[i] != oldest) fail($sformatf("retransmitted flit %0d, oldest is %0d",
                                                replayed[i], oldest));
    if (replay_start - first_start < 300 - 8 || replay_start - first_start > 300 + TIMER_SLACK)
      fail($sformatf("first retransmission %0d cycles after the flit, timeout 300",
                     replay_start - first_start));
    replays = replayed.size();

    u_peer.ack_hold = 1'b0;
    drain();
    expect_counter(CNT_REPLAY_TIMEOUT, replays, replays, "REPLAY_TIMEOUT");
    expect_counter(CNT_TX_REPLAY, replays, replays, "TX_REPLAY");
    finish_test($sformatf("%0d timeout retransmissions, first after %0d cycles", replays,
                          replay_start - first_start));
  endtask

  task automatic test_retrain();
    seq_t        target;
    logic [63:0] retrain_end;
    int unsigned sent_before;
    int unsigned messages;
    cfg_replay_timeout = 200;
    bring_up();
    target = u_peer.dut_wire_next + 2;
    u_peer.discard_rx(target, 5);
    for (int i = 0; i < 30; i++) send_to_dut(rand_range(1, MSG_MAX_SLOTS));
    `WAIT_UNTIL(u_peer.dut_retrain_msgs > 0, 8000, "a RETRAIN message")

    retrain_end = '0;
    foreach (u_peer.dut_log[i])
      if (retrain_end == 0 && u_peer.dut_log[i].hdr.ftype != FLIT_INIT &&
          u_peer.dut_log[i].hdr.pmsg == PMSG_RETRAIN)
        retrain_end = u_peer.dut_log[i].end_cycle;
    sent_before = 0;
    foreach (u_peer.dut_log[i])
      if (u_peer.dut_log[i].hdr.ftype == FLIT_PAYLOAD && u_peer.dut_log[i].hdr.seq == target &&
          u_peer.dut_log[i].end_cycle < retrain_end)
        sent_before++;
    if (sent_before != 5)
      fail($sformatf("RETRAIN after %0d transmissions of flit %0d, expected 5", sent_before,
                     target));
    `WAIT_UNTIL(u_peer.eidle_req_count > 0 && u_peer.eidle_req_cycle > retrain_end, 1000,
                "electrical idle after the RETRAIN message")
    drain();
    messages = 0;
    foreach (u_peer.dut_log[i])
      if (u_peer.dut_log[i].hdr.ftype != FLIT_INIT && u_peer.dut_log[i].hdr.pmsg == PMSG_RETRAIN)
        messages++;
    if (messages != 1) fail($sformatf("RETRAIN carried by %0d headers, expected 1", messages));
    expect_counter(CNT_RETRAIN, 1, 1, "RETRAIN");
    expect_irq(IRQ_RETRAIN, "RETRAIN");
    finish_test($sformatf("electrical idle requested %0d cycles after the RETRAIN message",
                          u_peer.eidle_req_cycle - retrain_end));
  endtask

  task automatic test_duplicate();
    seq_t        copy;
    seq_t        ack;
    logic [63:0] sent_at;
    logic [63:0] dup_end;
    logic [63:0] report;
    bring_up();
    for (int i = 0; i < 10; i++) send_to_peer(rand_range(1, MSG_MAX_SLOTS));
    drain();
    expect_counter(CNT_DUP, 0, 0, "DUP");

    copy    = u_peer.tx_next - 2;
    ack     = u_peer.tx_next - 1;
    sent_at = cycle;
    u_peer.send_duplicate(copy);
    wait_cycles(300);
    dup_end = '0;
    foreach (u_peer.peer_log[i])
      if (u_peer.peer_log[i].start_cycle > sent_at && u_peer.peer_log[i].hdr.ftype ==
          FLIT_PAYLOAD && u_peer.peer_log[i].hdr.seq == copy)
        dup_end = u_peer.peer_log[i].end_cycle;
    if (dup_end == 0) fail("peer did not send the duplicate");
    report = '0;
    foreach (u_peer.dut_log[i])
      if (report == 0 && u_peer.dut_log[i].start_cycle > dup_end &&
          u_peer.dut_log[i].hdr.ftype != FLIT_INIT && u_peer.dut_log[i].hdr.ack == ack)
        report = u_peer.dut_log[i].start_cycle;
    if (report == 0) fail("ACK not reported again after the duplicate");
    if (report - dup_end > ACK_REACTION)
      fail($sformatf("ACK reported again %0d cycles after the duplicate", report - dup_end));
    expect_counter(CNT_DUP, 1, 1, "DUP");
    finish_test($sformatf("ACK reported again %0d cycles after the duplicate",
                          report - dup_end));
  endtask

  task automatic test_out_of_window();
    seq_t              far;
    payload_t          payload;
    logic [SLOT_W-1:0] slots[$];
    logic [63:0]       sent_at;
    bring_up();
    for (int i = 0; i < 5; i++) begin
      send_to_dut(rand_range(1, MSG_MAX_SLOTS));
      send_to_peer(rand_range(1, MSG_MAX_SLOTS));
    end
    drain();

    far = u_peer.tx_next + WINDOW + 100;
    make_message(1, slots);
    payload = '0;
    payload[SLOT_W-1:0] = slots[0];
    sent_at = cycle;
    u_peer.send_raw_payload(far, payload, 4'd1, 4'd0);
    wait_cycles(400);
    expect_counter(CNT_PROTO_DROP, 1, 1, "PROTO_DROP");
    expect_counter(CNT_DUP, 0, 0, "DUP");
    expect_irq(IRQ_PROTO_ERR, "PROTO_ERR");
    foreach (u_peer.dut_log[i])
      if (u_peer.dut_log[i].start_cycle > sent_at && u_peer.dut_log[i].hdr.ftype != FLIT_INIT
          && u_peer.dut_log[i].hdr.nak != 0)
        fail($sformatf("DUT sent NAK offset %0d after the out-of-window flit",
                       u_peer.dut_log[i].hdr.nak));

    for (int i = 0; i < 5; i++) begin
      send_to_dut(rand_range(1, MSG_MAX_SLOTS));
      send_to_peer(rand_range(1, MSG_MAX_SLOTS));
    end
    finish_test();
  endtask

  task automatic test_seq_wrap();
    int unsigned starts[3] = '{100, 500, 990};
    int unsigned episode;
    int unsigned wrapped_full;
    int unsigned target;
    seq_t        frozen;
    bring_up();
    episode      = 0;
    wrapped_full = 0;
    target       = 1150;
    fork
      while (u_peer.dut_new_total < target || u_peer.tx_new_total < target) begin
        if (src_queue.size() < 64 && u_peer.dut_new_total < target) send_to_dut(MSG_MAX_SLOTS);
        if (u_peer.tx_slots.size() < 64 && u_peer.tx_new_total < target)
          send_to_peer(MSG_MAX_SLOTS);
        @(posedge clk);
      end
    join_none
    while (u_peer.dut_new_total < target || u_peer.tx_new_total < target) begin

      // Hold ACKs until the window is full, then release
      if (episode < 3 && u_peer.dut_new_total >= starts[episode]) begin
        u_peer.ack_hold = 1'b1;
        frozen = u_peer.reported_ack;
        `WAIT_UNTIL(seq_dist(u_peer.dut_wire_next, frozen + 1'b1) == WINDOW, 2000,
                    "the DUT window to fill")
        if (frozen > SEQ_MOD - WINDOW - 1) wrapped_full++;
        wait_cycles(80);
        if (seq_dist(u_peer.dut_wire_next, frozen + 1'b1) != WINDOW)
          fail("DUT window moved while ACKs were withheld");
        u_peer.ack_hold = 1'b0;
        episode++;
      end
      @(posedge clk);
      if (cycle > watchdog - 100) break;
    end
    if (wrapped_full == 0) fail("no full window spanned the sequence wrap");
    finish_test($sformatf("%0d new flits each way, %0d full windows", u_peer.dut_new_total,
                          episode));
  endtask

  task automatic test_tail_loss();
    seq_t tail;
    bit   seen_by_control;
    cfg_replay_timeout    = 4000;
    u_peer.replay_timeout = 6000;
    bring_up();

    // Last DUT flit of a burst lost
    tail = u_peer.dut_wire_next + 1;
    u_peer.discard_rx(tail, 1);
    send_to_dut(MSG_MAX_SLOTS);
    `WAIT_UNTIL(u_peer.dut_sent.exists(int'(tail)), 2000, "the tail flit")
    wait_cycles(100);
    send_to_peer(1);
    drain();
    seen_by_control = 1'b0;
    foreach (u_peer.gap_log[i])
      if (u_peer.gap_log[i].from_control && u_peer.gap_log[i].seq == tail) seen_by_control = 1'b1;
    if (!seen_by_control) fail($sformatf("loss of flit %0d not shown by a control flit", tail));
    if (u_peer.dut_sent[int'(tail)] != 2)
      fail($sformatf("flit %0d sent %0d times", tail, u_peer.dut_sent[int'(tail)]));

    // Last peer flit of a burst lost
    tail = u_peer.tx_next + 1;
    u_peer.drop_payload(tail);
    send_to_peer(MSG_MAX_SLOTS);
    wait_cycles(200);
    send_to_dut(1);
    drain();
    if (!u_peer.dut_naks.exists(int'(tail)))
      fail($sformatf("DUT never NAKed the lost tail flit %0d", tail));
    expect_counter(CNT_REPLAY_TIMEOUT, 0, 0, "REPLAY_TIMEOUT");
    finish_test();
  endtask

  task automatic test_miscorrect();
    seq_t target;
    u_peer.replay_timeout = 6000;
    bring_up();
    target = u_peer.tx_next + 1;
    u_peer.miscorrect_payload(target);
    for (int i = 0; i < 8; i++) send_to_peer(MSG_MAX_SLOTS);
    drain();
    expect_counter(CNT_CRC_FAIL, 1, 1, "CRC_FAIL");
    expect_counter(CNT_FEC_UNCORR, 0, 0, "FEC_UNCORR");
    if (!u_peer.dut_naks.exists(int'(target)))
      fail($sformatf("DUT never NAKed the miscorrected flit %0d", target));
    finish_test();
  endtask

  task automatic test_credit_hold();
    logic [63:0] stalled;
    int unsigned new_flits;
    int unsigned control_flits;
    cfg_credit_timeout = 4000;
    bring_up();
    u_peer.credit_hold = 1'b1;
    for (int i = 0; i < 80; i++) send_to_dut(MSG_MAX_SLOTS);
    `WAIT_UNTIL(u_peer.dut_new_total >= CREDITS_INIT, 4000, "64 new flits")
    stalled = cycle;
    for (int i = 0; i < 10; i++) send_to_peer(rand_range(1, MSG_MAX_SLOTS));
    wait_cycles(400);
    new_flits     = dut_flits_after(stalled, cycle, FLIT_PAYLOAD, 1'b1);
    control_flits = dut_flits_after(stalled, cycle, FLIT_CONTROL, 1'b0);
    if (new_flits != 0) fail($sformatf("%0d new payload flits without credit", new_flits));
    if (control_flits == 0) fail("no control flit while credit was withheld");
    u_peer.credit_hold = 1'b0;
    finish_test($sformatf("%0d control flits during the credit stall", control_flits));
  endtask

  task automatic test_credit_req();
    int unsigned requests;
    cfg_credit_timeout = 300;
    bring_up();
    u_peer.credit_hold = 1'b1;
    for (int i = 0; i < 80; i++) send_to_dut(MSG_MAX_SLOTS);
    `WAIT_UNTIL(u_peer.dut_new_total >= CREDITS_INIT, 4000, "64 new flits")
    wait_cycles(20);
    u_peer.drop_control();
    u_peer.credit_hold = 1'b0;
    `WAIT_UNTIL(u_peer.dut_credit_reqs > 0, 3000, "a CREDIT_REQ message")
    drain();
    read_counter(CNT_CREDIT_REQ, requests);
    if (requests == 0) fail("CREDIT_REQ counter is 0");
    expect_counter(CNT_RETRAIN, 0, 0, "RETRAIN");
    finish_test($sformatf("%0d credit requests", requests));
  endtask

  task automatic test_peer_reset();
    seq_t        lost;
    int unsigned slots_before;
    bring_up();
    send_to_dut(3);
    send_to_peer(3);
    drain();

    // Head of a two-flit message delivered, tail lost
    lost = u_peer.tx_next + 1;
    u_peer.drop_payload(lost);
    u_peer.replay_hold = 1'b1;
    slots_before = sink_slots;
    send_to_peer(MSG_MAX_SLOTS);
    `WAIT_UNTIL(sink_slots >= slots_before + SLOTS, 2000, "the head of the message")
    wait_cycles(50);
    u_peer.peer_reset();
    u_peer.replay_hold = 1'b0;
    `WAIT_UNTIL(sink_aborts > 0, 4000, "an abort beat at the receive port")
    wait_link_up();
    expect_counter(CNT_PEER_RESET, 1, 1, "PEER_RESET");
    expect_irq(IRQ_PEER_RESET, "PEER_RESET");

    send_to_dut(5);
    send_to_peer(5);
    finish_test();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    cycle              = '0;
    tb_errors          = 0;
    rst_n              = 1'b0;
    psel               = 1'b0;
    penable            = 1'b0;
    pwrite             = 1'b0;
    paddr              = '0;
    pwdata             = '0;
    pstrb              = '0;
    pprot              = '0;
    apb_done           = 1'b0;
    src_pending        = 1'b0;
    src_valid_pct      = 100;
    src_random_size    = 1'b0;
    src_slots_sent     = 0;
    sink_ready_pct     = 100;
    sink_ready         = 1'b1;
    sink_held          = 1'b0;
    sink_msg_left      = 0;
    sink_slots         = 0;
    sink_aborts        = 0;
    cfg_replay_timeout = '0;
    cfg_credit_timeout = '0;
    s_axis_tvalid      = 1'b0;
    m_axis_tready      = 1'b0;

    if (!$value$plusargs("test=%s", test_kind)) test_kind = "link_up";
    if (!$value$plusargs("name=%s", test_name)) test_name = test_kind;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 100000;
    if ($test$plusargs("verbose")) u_peer.verbose = 1'b1;
    rand_state = 32'h9e37_79b9 ^ seed;
    void'(rand32());
    @(posedge clk);
    u_peer.seed(seed * 7 + 3);

    case (test_kind)
      "link_up":        test_link_up();
      "msg_each_way":   test_msg_each_way();
      "nak_retransmit": test_nak_retransmit();
      "replay_timeout": test_replay_timeout();
      "retrain":        test_retrain();
      "duplicate":      test_duplicate();
      "out_of_window":  test_out_of_window();
      "seq_wrap":       test_seq_wrap();
      "tail_loss":      test_tail_loss();
      "miscorrect":     test_miscorrect();
      "credit_hold":    test_credit_hold();
      "credit_req":     test_credit_req();
      "peer_reset":     test_peer_reset();
      default:          fail($sformatf("unknown test %s", test_kind));
    endcase
  end

endmodule

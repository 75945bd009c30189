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
  localparam logic [11:0] REG_WIDTH_TIMEOUT  = 12'h02c;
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
  localparam int unsigned CNT_WIDTH_CHANGE   = 21;
  localparam int unsigned CNT_CREDIT_REQ     = 22;
  localparam int unsigned CNT_LINK_UP        = 23;

  // Interrupt bits
  localparam int unsigned IRQ_LINK_UP        = 0;
  localparam int unsigned IRQ_PEER_RESET     = 1;
  localparam int unsigned IRQ_RETRAIN        = 2;
  localparam int unsigned IRQ_PROTO_ERR      = 4;

  // Bench allowance for the NAK timer and header pipeline at x8
  localparam int unsigned TIMER_SLACK        = 48;

  // Fixed part of the ACK bound. A flit handed to the encoder just before an
  // ACK or NAK took effect can still start one flit time after it.
  localparam int unsigned ACK_SETTLE         = 8;

  // Flit time and widths
  localparam int unsigned X8_FLIT_CYCLES     = FLIT_BYTES / (LANE_W / 8 * 8);
  localparam int unsigned WIDTH_WINDOW_FLITS = 50;

  // Reset values of the timers
  localparam int unsigned QUIET_CYCLES       = 512;

  // STATUS fields
  localparam int unsigned STATUS_WIDTH_BUSY  = 26;
  localparam int unsigned STATUS_REPLAY_EMPTY = 27;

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
  logic                         link_up;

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
    .link_up_o        (link_up),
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
  int unsigned link_lanes;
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

  // ===========================================================================
  // Bounds at the link width
  // ===========================================================================
  function automatic int unsigned flit_cycles();
    return FLIT_BYTES / (LANE_W / 8 * link_lanes);
  endfunction

  // The flit handed to the encoder before the NAK took effect, then the
  // retransmission in the next flit time
  function automatic int unsigned nak_reaction();
    return ACK_SETTLE + 2 * flit_cycles();
  endfunction

  // An unreported ACK waits for the ACK bound in cycles, and its header then
  // goes out like a NAK
  function automatic int unsigned ack_reaction();
    return int'(DEF_ACK_CYCLES) + nak_reaction();
  endfunction

  // A timeout retransmission of the oldest flit goes out like a NAKed one
  function automatic int unsigned replay_late();
    return nak_reaction();
  endfunction

  // The timer can start at the header, up to 8 cycles and the flit time
  // beyond x8 before the flit starts on the wire
  function automatic int unsigned replay_early();
    return ACK_SETTLE + timer_early();
  endfunction

  // A header driven by a cycle timer can wait for the control-flit decision,
  // for a header taken by another NAK and for the flit ahead of it on the
  // wire, one flit time each. TIMER_SLACK holds the x8 share of these.
  function automatic int unsigned timer_slack();
    return TIMER_SLACK + 3 * (flit_cycles() - X8_FLIT_CYCLES);
  endfunction

  // A header can be built up to one flit time before it starts on the wire,
  // so a timer measured between wire starts can look short. At x8 the few
  // cycles from the header to the timer start cover this.
  function automatic int unsigned timer_early();
    return flit_cycles() - X8_FLIT_CYCLES;
  endfunction

  // Time for the DUT to act on a few peer power messages, which go one per header
  function automatic int unsigned width_window();
    return WIDTH_WINDOW_FLITS * flit_cycles();
  endfunction

  function automatic logic [31:0] ctrl_width(int unsigned lanes);
    return (lanes == 2) ? 32'h0000_0000 : (lanes == 4) ? 32'h0000_0001 : 32'h0000_0002;
  endfunction

  // Width request and acknowledge codes of the power message table
  function automatic logic [PMSG_W-1:0] width_code(bit is_ack, bit tag, int unsigned lanes);
    int unsigned base;
    base = tag ? (is_ack ? 13 : 10) : (is_ack ? 5 : 1);
    return PMSG_W'(base + ((lanes == 8) ? 0 : (lanes == 4) ? 1 : 2));
  endfunction

  function automatic int unsigned third_width(int unsigned first, int unsigned second);
    for (int unsigned lanes = 2; lanes <= 8; lanes *= 2)
      if (lanes != first && lanes != second) return lanes;
    return 0;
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
  logic [SLOT_W-1:0]          forbidden[$];

  function automatic void sink_slot(logic [SLOT_W-1:0] data, logic start);
    foreach (forbidden[i])
      if (forbidden[i] === data) tb_error("receive slot from a flit of the old session");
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

    // A message cut by the reset of this end is lost
    if (!rst_n) sink_msg_left = 0;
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

  // Link-up output, low in reset and high when a beat other than an abort is
  // first offered at the receive port
  bit link_up_held;

  always @(posedge clk) begin
    if (!rst_n && link_up !== 1'b0) tb_error($sformatf("link_up_o is %b in reset", link_up));
    if (rst_n && $isunknown(link_up)) tb_error("link_up_o unknown");
    if (rst_n && m_axis_tvalid && !link_up_held && !m_axis_tuser[AXIS_ABORT_BIT] &&
        link_up !== 1'b1)
      tb_error("receive beat offered with link_up_o low");
    link_up_held = rst_n && m_axis_tvalid && !m_axis_tready;
  end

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
  logic [APB_DATA_W-1:0] cfg_width_timeout;

  task automatic wait_link_up();
    logic [APB_DATA_W-1:0] status;
    logic [63:0]           start;
    start = cycle;
    forever begin
      apb_read(REG_STATUS, status);
      if (status[2:0] == LINK_UP && u_peer.is_up() && u_peer.tx_lanes == link_lanes) break;
      wait_cycles(32);
      if (cycle - start > BRING_UP_LIMIT) begin
        dump_counters();
        fail($sformatf("link not up after %0d cycles (state %0d, width %0d, peer up %0b)",
                       cycle - start, status[2:0], status[5:4], u_peer.is_up()));
      end
    end
  endtask

  // Standby off, link width, every interrupt enabled
  task automatic configure();
    logic [APB_DATA_W-1:0] id;
    apb_read(REG_ID, id);
    if (id != 32'h504c_4c01) fail($sformatf("ID register reads %h", id));
    apb_write(REG_CTRL, ctrl_width(link_lanes));
    apb_write(REG_IRQ_ENABLE, 32'h0000_007f);
    if (cfg_replay_timeout != 0) apb_write(REG_REPLAY_TIMEOUT, cfg_replay_timeout);
    if (cfg_credit_timeout != 0) apb_write(REG_CREDIT_TIMEOUT, cfg_credit_timeout);
    if (cfg_width_timeout != 0) apb_write(REG_WIDTH_TIMEOUT, cfg_width_timeout);
  endtask

  task automatic bring_up();
    rst_n = 1'b0;
    wait_cycles(RESET_CYCLES);
    @(negedge clk);
    rst_n = 1'b1;
    configure();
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

    // The configured width is in force on an idle link
    apb_read(REG_STATUS, status);
    if (status[5:4] != ctrl_width(link_lanes))
      fail($sformatf("transmit width %0d, not x%0d, 3000 cycles after link-up (status %h)",
                     status[5:4], link_lanes, status));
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
    if (replay_start - nak_end > nak_reaction())
      fail($sformatf("retransmission started %0d cycles after the NAK, bound %0d at x%0d",
                     replay_start - nak_end, nak_reaction(), link_lanes));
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
    if (replay_start - first_start + replay_early() < cfg_replay_timeout ||
        replay_start - first_start > cfg_replay_timeout + replay_late())
      fail($sformatf("first retransmission %0d cycles after the flit, %0d to %0d at x%0d",
                     replay_start - first_start, cfg_replay_timeout - replay_early(),
                     cfg_replay_timeout + replay_late(), link_lanes));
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
    if (report - dup_end > ack_reaction())
      fail($sformatf("ACK reported again %0d cycles after the duplicate, bound %0d at x%0d",
                     report - dup_end, ack_reaction(), link_lanes));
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

  // Full windows each way, one of each across the wrap. The DUT window fills
  // while the peer withholds its ACK; the peer window fills behind a lost flit
  // whose retransmission is held, so the DUT reorders 63 flits around 1023.
  task automatic test_seq_wrap();
    localparam int unsigned PEER_LOST = 1020;
    int unsigned starts[3] = '{100, 500, 990};
    int unsigned episode;
    int unsigned wrapped_full;
    int unsigned target;
    seq_t        frozen;
    seq_t        newest;
    logic [63:0] full_at;
    bit          peer_done;
    int unsigned peer_acks;
    bring_up();
    episode      = 0;
    wrapped_full = 0;
    peer_done    = 1'b0;
    target       = 1150;
    u_peer.drop_payload(seq_t'(PEER_LOST));
    u_peer.replay_hold = 1'b1;
    fork
      while (u_peer.dut_new_total < target || u_peer.tx_new_total < target) begin
        if (src_queue.size() < 64 && u_peer.dut_new_total < target) send_to_dut(MSG_MAX_SLOTS);
        if (u_peer.tx_slots.size() < 64 && u_peer.tx_new_total < target)
          send_to_peer(MSG_MAX_SLOTS);
        @(posedge clk);
      end
    join_none
    while (u_peer.dut_new_total < target || u_peer.tx_new_total < target) begin

      // DUT window: hold ACKs until it is full, then release
      if (episode < 3 && u_peer.dut_new_total >= starts[episode]) begin
        u_peer.ack_hold = 1'b1;
        frozen = u_peer.reported_ack;
        `WAIT_UNTIL(seq_dist(u_peer.dut_wire_next, frozen + 1'b1) == WINDOW, 2000,
                    "the DUT window to fill")
        wait_cycles(80);
        if (seq_dist(u_peer.dut_wire_next, frozen + 1'b1) != WINDOW)
          fail("DUT window moved while ACKs were withheld");
        newest = u_peer.dut_wire_next - 1'b1;
        $display("%s: DUT window full from %0d to %0d", test_name, seq_t'(frozen + 1'b1), newest);
        if (newest < seq_t'(frozen + 1'b1)) wrapped_full++;
        u_peer.ack_hold = 1'b0;
        episode++;
      end

      // Peer window: 64 flits from the lost one, then its retransmission
      if (!peer_done && u_peer.tx_oldest == seq_t'(PEER_LOST) &&
          u_peer.tx_outstanding() == WINDOW) begin
        full_at = cycle;
        wait_cycles(300);
        if (u_peer.tx_oldest != seq_t'(PEER_LOST)) fail("a DUT ACK passed the lost flit");
        if (!u_peer.dut_naks.exists(PEER_LOST)) fail($sformatf("DUT never NAKed flit %0d", PEER_LOST));
        peer_acks = 0;
        foreach (u_peer.dut_log[i]) begin
          if (u_peer.dut_log[i].start_cycle <= full_at || u_peer.dut_log[i].hdr.ftype == FLIT_INIT)
            continue;
          peer_acks++;
          if (u_peer.dut_log[i].hdr.ack != seq_t'(PEER_LOST - 1))
            fail($sformatf("DUT ACK %0d with flit %0d missing", u_peer.dut_log[i].hdr.ack,
                           PEER_LOST));
          if (u_peer.dut_log[i].hdr.nak != 0 && u_peer.dut_log[i].hdr.nak != 1)
            fail($sformatf("DUT NAK offset %0d with only flit %0d missing",
                           u_peer.dut_log[i].hdr.nak, PEER_LOST));
        end
        if (peer_acks == 0) fail("no DUT header while the peer window was full");
        $display("%s: peer window full from %0d to %0d, %0d DUT headers with ACK %0d", test_name,
                 PEER_LOST, seq_t'(u_peer.tx_next - 1'b1), peer_acks, PEER_LOST - 1);
        u_peer.replay_hold = 1'b0;
        peer_done = 1'b1;
      end
      @(posedge clk);
      if (cycle > watchdog - 100) break;
    end
    if (wrapped_full == 0) fail("no full DUT window spanned the sequence wrap");
    if (!peer_done) fail("the peer window never filled behind the lost flit");
    drain();
    expect_counter(CNT_PROTO_DROP, 0, 0, "PROTO_DROP");
    finish_test($sformatf("%0d new flits each way, %0d full DUT windows, one full peer window",
                          u_peer.dut_new_total, episode));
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
    seq_t        target;
    int unsigned sent;
    u_peer.replay_timeout = 6000;
    bring_up();
    target = u_peer.tx_next + 1;
    u_peer.miscorrect_payload(target);
    for (int i = 0; i < 8; i++) send_to_peer(MSG_MAX_SLOTS);
    drain();

    // Two symbols of one codeword that the reference decoder corrects to a
    // wrong flit, which only the CRC rejects
    if (u_peer.miscorrections != 1) fail("no miscorrecting pattern was injected");
    if (u_peer.miscorrect_first % 3 != u_peer.miscorrect_codeword ||
        u_peer.miscorrect_second % 3 != u_peer.miscorrect_codeword)
      fail("the two errors are not in one codeword");
    expect_counter(CNT_CRC_FAIL, 1, 1, "CRC_FAIL");
    expect_counter(CNT_FEC_UNCORR, 0, 0, "FEC_UNCORR");
    expect_counter(CNT_DUP, 0, 0, "DUP");
    if (!u_peer.dut_naks.exists(int'(target)))
      fail($sformatf("DUT never NAKed the miscorrected flit %0d", target));
    sent = 0;
    foreach (u_peer.peer_log[i])
      if (u_peer.peer_log[i].hdr.ftype == FLIT_PAYLOAD && u_peer.peer_log[i].hdr.seq == target) sent++;
    if (sent != 2) fail($sformatf("flit %0d sent %0d times, expected 2", target, sent));
    finish_test($sformatf("bytes %0d and %0d of codeword %0d", u_peer.miscorrect_first,
                          u_peer.miscorrect_second, u_peer.miscorrect_codeword));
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
  // Helpers of the model-check and reset tests
  // ===========================================================================
  bit feed_stop;

  // Keeps both directions busy, one message per peer flit
  task automatic feed_traffic();
    feed_stop = 1'b0;
    fork
      while (!feed_stop) begin
        if (src_queue.size() < 48) send_to_dut(rand_range(1, MSG_MAX_SLOTS));
        if (u_peer.tx_slots.size() < 48) send_to_peer(SLOTS);
        @(posedge clk);
      end
    join_none
  endtask

  task automatic reset_dut(int unsigned length);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(length);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Messages that the DUT accepted and the peer has not delivered are lost in a
  // reset of the DUT. A message cut in the source queue is dropped as well.
  function automatic void lose_dut_messages();
    while (src_queue.size() > 0 && !src_queue[0].start) void'(src_queue.pop_front());
    while (u_peer.rx_expect.size() > src_queue.size()) void'(u_peer.rx_expect.pop_front());
    u_peer.rx_msg_left = 0;
  endfunction

  // Slots that left the peer in flits of the old session must never be delivered
  function automatic void forbid_old_session();
    while (u_peer.out_expect.size() > u_peer.tx_slots.size()) begin
      forbidden.push_back(u_peer.out_expect[0].data);
      void'(u_peer.out_expect.pop_front());
    end
  endfunction

  // Polls the link state from the release of the DUT reset until it is up
  task automatic watch_quiet(logic [63:0] release_at, output logic [63:0] up_at);
    logic [APB_DATA_W-1:0] status;
    up_at = '0;
    while (up_at == 0) begin
      apb_read(REG_STATUS, status);
      if (status[2:0] == LINK_UP) up_at = cycle;
      else if (status[2:0] != LINK_QUIET && cycle + 8 < release_at + QUIET_CYCLES)
        fail($sformatf("link state %0d %0d cycles after the reset, expected QUIET", status[2:0],
                       cycle - release_at));
      if (cycle - release_at > BRING_UP_LIMIT) fail("DUT not up after its reset");
      wait_cycles(4);
    end
    if (up_at < release_at + QUIET_CYCLES)
      fail($sformatf("DUT up %0d cycles after its reset, inside the quiet time", up_at -
                     release_at));
  endtask

  // Checks of the DUT flits between its reset and the new session
  task automatic check_new_session(logic [63:0] release_at, int unsigned peer_up_before,
                                  int unsigned sessions);
    foreach (u_peer.dut_log[i]) begin
      if (u_peer.dut_log[i].start_cycle <= release_at) continue;
      if (u_peer.dut_log[i].hdr.ftype == FLIT_INIT) begin
        if (u_peer.dut_log[i].start_cycle < release_at + QUIET_CYCLES &&
            u_peer.dut_log[i].hdr.pmsg[1:0] != 2'b00)
          fail($sformatf("DUT init flit with seen %0b up %0b in its quiet time",
                         u_peer.dut_log[i].hdr.pmsg[INIT_SEEN_BIT],
                         u_peer.dut_log[i].hdr.pmsg[INIT_UP_BIT]));
      end else if (u_peer.dut_log[i].start_cycle < u_peer.up_cycle) begin
        fail("DUT sent a payload or control flit before the new session");
      end
    end
    if (u_peer.link_ups != peer_up_before + sessions)
      fail($sformatf("peer went up %0d times after the DUT reset, expected %0d",
                     u_peer.link_ups - peer_up_before, sessions));
  endtask

  function automatic int unsigned peer_payload_between(logic [63:0] from_cycle,
                                                       logic [63:0] to_cycle);
    int unsigned count;
    count = 0;
    foreach (u_peer.peer_log[i])
      if (u_peer.peer_log[i].start_cycle > from_cycle && u_peer.peer_log[i].start_cycle <= to_cycle
          && u_peer.peer_log[i].hdr.ftype == FLIT_PAYLOAD)
        count++;
    return count;
  endfunction

  function automatic int unsigned dut_flits_at_other_width(logic [63:0] from_cycle,
                                                           logic [63:0] to_cycle,
                                                           int unsigned lanes);
    int unsigned count;
    count = 0;
    foreach (u_peer.dut_log[i])
      if (u_peer.dut_log[i].start_cycle > from_cycle && u_peer.dut_log[i].start_cycle <= to_cycle
          && u_peer.dut_log[i].hdr.ftype != FLIT_INIT && u_peer.dut_log[i].lanes != lanes)
        count++;
    return count;
  endfunction

  // Power messages of the DUT after a cycle, one entry per header
  function automatic void dut_pmsgs(logic [63:0] from_cycle, output logic [PMSG_W-1:0] codes[$],
                                    output logic [63:0] ends[$]);
    codes.delete();
    ends.delete();
    foreach (u_peer.dut_log[i])
      if (u_peer.dut_log[i].start_cycle > from_cycle && u_peer.dut_log[i].hdr.ftype != FLIT_INIT
          && u_peer.dut_log[i].hdr.pmsg != PMSG_NONE) begin
        codes.push_back(u_peer.dut_log[i].hdr.pmsg);
        ends.push_back(u_peer.dut_log[i].end_cycle);
      end
  endfunction

  // Both transmitters at the configured width after link-up
  task automatic settle_width();
    logic [APB_DATA_W-1:0] status;
    logic [63:0]           start;
    start = cycle;
    forever begin
      apb_read(REG_STATUS, status);
      if (status[5:4] == ctrl_width(link_lanes) && !status[STATUS_WIDTH_BUSY]) break;
      if (cycle - start > 2000)
        fail($sformatf("DUT not at x%0d after link-up (status %h)", link_lanes, status));
      wait_cycles(8);
    end
  endtask

  // A new DUT width request toggles the tag of the last one, and the first
  // after link-up carries tag 0
  function automatic bit next_request_tag();
    logic [PMSG_W-1:0] codes[$];
    logic [63:0]       ends[$];
    bit                tag;
    tag = 1'b0;
    dut_pmsgs(u_peer.up_cycle, codes, ends);
    foreach (codes[i])
      for (int unsigned lanes = 2; lanes <= 8; lanes *= 2)
        if (codes[i] == width_code(1'b0, 1'b0, lanes)) tag = 1'b1;
        else if (codes[i] == width_code(1'b0, 1'b1, lanes)) tag = 1'b0;
    return tag;
  endfunction

  task automatic expect_width(int unsigned lanes, bit busy, string what);
    logic [APB_DATA_W-1:0] status;
    width_e                width;
    width = (lanes == 8) ? WIDTH_X8 : (lanes == 4) ? WIDTH_X4 : WIDTH_X2;
    apb_read(REG_STATUS, status);
    if (status[5:4] != width || status[STATUS_WIDTH_BUSY] != busy)
      fail($sformatf("%s: STATUS %h, expected TX_WIDTH %0d and WIDTH_BUSY %0b", what, status,
                     width, busy));
  endtask

  // A few messages each way, so that the DUT transmits at its width in force
  task automatic some_traffic();
    for (int i = 0; i < 3; i++) begin
      send_to_dut(rand_range(1, MSG_MAX_SLOTS));
      send_to_peer(rand_range(1, MSG_MAX_SLOTS));
    end
    `WAIT_UNTIL(drained(), DRAIN_LIMIT, "delivery of the width-phase traffic")
  endtask

  // ===========================================================================
  // Model-check counterexamples
  // ===========================================================================
  task automatic test_full_buffer_ack();
    logic [63:0] last_end;
    logic [63:0] stall_end;
    logic [63:0] first_report;
    int unsigned reports;
    int unsigned acked;
    int unsigned count;
    hdr_t        hdr;
    bring_up();
    sink_ready_pct = 0;
    wait_cycles(4);
    for (int i = 0; i <= WINDOW; i++) send_to_peer(SLOTS);
    `WAIT_UNTIL(u_peer.tx_new_total >= WINDOW, 4000, "64 peer payload flits")
    wait_cycles(8 * DEF_ACK_CYCLES);
    stall_end = cycle;
    if (u_peer.tx_new_total != WINDOW) fail("peer sent flit 64 with the receive port stalled");

    // Every DUT header during the stall
    last_end = '0;
    foreach (u_peer.peer_log[i])
      if (u_peer.peer_log[i].hdr.ftype == FLIT_PAYLOAD && u_peer.peer_log[i].hdr.seq == WINDOW - 1)
        last_end = u_peer.peer_log[i].end_cycle;
    reports = 0;
    acked   = 0;
    foreach (u_peer.dut_log[i]) begin
      hdr = u_peer.dut_log[i].hdr;
      if (hdr.ftype == FLIT_INIT || u_peer.dut_log[i].start_cycle > stall_end) continue;
      count = seq_dist(hdr.ack + 1'b1, '0);
      if (count < acked) fail($sformatf("DUT ACK went back from %0d to %0d", acked - 1, hdr.ack));
      acked = count;
      if (hdr.credit != 0)
        fail($sformatf("DUT returned credit count %0d with the receive port stalled", hdr.credit));
      if (hdr.nak != 0) fail($sformatf("DUT sent NAK offset %0d", hdr.nak));
      if (hdr.ack == WINDOW - 1) begin
        if (reports == 0) first_report = u_peer.dut_log[i].start_cycle - last_end;
        if (reports == 0 && first_report > ack_reaction())
          fail($sformatf("ACK 63 reported %0d cycles after flit 63, bound %0d at x%0d",
                         first_report, ack_reaction(), link_lanes));
        reports++;
      end
    end
    if (reports == 0) fail("no DUT header with ACK 63");

    // Receive port resumes
    sink_ready_pct = 100;
    `WAIT_UNTIL(u_peer.tx_new_total > WINDOW, 4000, "flit 64 after the receive port resumed")
    drain();
    if (u_peer.dut_credit != credit_t'(WINDOW + 1))
      fail($sformatf("DUT credit count %0d after delivery, expected 65", u_peer.dut_credit));
    expect_counter(CNT_DUP, 0, 0, "DUP");
    expect_counter(CNT_PROTO_DROP, 0, 0, "PROTO_DROP");
    expect_counter(CNT_RX_PAYLOAD, WINDOW + 1, WINDOW + 1, "RX_PAYLOAD");
    finish_test($sformatf("%0d DUT headers with ACK 63 during the stall, the first %0d cycles %s",
                          reports, first_report, "after flit 63"));
  endtask

  // One header with the ACK of every flit received, released around the replay
  // timeout of the oldest flit. With a busy transmitter the retransmission
  // waits for the flit in progress, so a waiting retransmission is cancelled.
  task automatic replay_episode(int unsigned timeout, int unsigned flits, int unsigned offset,
                                output bit raced, output longint latest);
    seq_t                  first;
    seq_t                  last;
    logic [63:0]           sent_at;
    logic [63:0]           first_start;
    logic [63:0]           release_at;
    logic [63:0]           ack_end;
    logic [APB_DATA_W-1:0] status;
    u_peer.ack_hold = 1'b1;
    first   = u_peer.dut_wire_next;
    sent_at = cycle;
    for (int unsigned i = 0; i < flits; i++) send_to_dut(SLOTS);
    `WAIT_UNTIL(u_peer.dut_sent.exists(int'(first)) && u_peer.dut_wire_next != first, 2000,
                "the first DUT flit")
    first_start = '0;
    foreach (u_peer.dut_log[i])
      if (first_start == 0 && u_peer.dut_log[i].start_cycle > sent_at &&
          u_peer.dut_log[i].hdr.ftype == FLIT_PAYLOAD && u_peer.dut_log[i].hdr.seq == first)
        first_start = u_peer.dut_log[i].start_cycle;
    while (cycle + 24 < first_start + timeout + offset) @(posedge clk);
    release_at        = cycle;
    u_peer.ack_hold   = 1'b0;
    u_peer.report_now = 1'b1;
    `WAIT_UNTIL(drained(), DRAIN_LIMIT, "delivery of the episode")
    wait_cycles(2 * timeout);

    ack_end = '0;
    foreach (u_peer.peer_log[i])
      if (ack_end == 0 && u_peer.peer_log[i].start_cycle > release_at &&
          u_peer.peer_log[i].hdr.ftype != FLIT_INIT) begin
        ack_end = u_peer.peer_log[i].end_cycle;
        last    = u_peer.peer_log[i].hdr.ack;
      end
    if (ack_end == 0 || seq_dist(last, first) >= flits)
      fail($sformatf("peer header after the release does not acknowledge flit %0d", first));

    // Retransmissions of the retired flits
    raced  = 1'b0;
    latest = -longint'(timeout);
    foreach (u_peer.dut_log[i]) begin
      if (u_peer.dut_log[i].start_cycle <= sent_at || u_peer.dut_log[i].is_new ||
          u_peer.dut_log[i].hdr.ftype != FLIT_PAYLOAD ||
          seq_dist(u_peer.dut_log[i].hdr.seq, first) > seq_dist(last, first))
        continue;
      if (u_peer.dut_log[i].start_cycle > ack_end + ACK_SETTLE + flit_cycles())
        fail($sformatf("flit %0d retransmitted %0d cycles after the ACK that retired it",
                       u_peer.dut_log[i].hdr.seq, u_peer.dut_log[i].start_cycle - ack_end));
      raced = 1'b1;
      if (longint'(u_peer.dut_log[i].start_cycle) - longint'(ack_end) > latest)
        latest = longint'(u_peer.dut_log[i].start_cycle) - longint'(ack_end);
    end
    apb_read(REG_STATUS, status);
    if (!status[STATUS_REPLAY_EMPTY])
      fail($sformatf("replay buffer not empty after delivery (status %h)", status));
  endtask

  task automatic test_ack_cancels_replay();
    localparam int unsigned TIMEOUT  = 200;
    localparam int unsigned EPISODES = 24;
    bit          raced;
    longint      latest;
    int unsigned races;
    longint      closest;
    cfg_replay_timeout    = TIMEOUT;
    u_peer.replay_timeout = 6000;
    bring_up();
    races   = 0;
    closest = -longint'(TIMEOUT);

    // Idle transmitter, six flits, then a busy one, sixty flits
    for (int unsigned episode = 0; episode < 2 * EPISODES; episode++) begin
      replay_episode(TIMEOUT, (episode < EPISODES) ? 6 : 60, episode % EPISODES, raced, latest);
      if (raced) races++;
      if (latest > closest) closest = latest;
    end
    finish_test($sformatf("%0d of %0d episodes retransmitted, the latest %0d cycles after the ACK",
                          races, 2 * EPISODES, closest));
  endtask

  task automatic test_nak_wrap();
    seq_t        base;
    int unsigned gap;
    int unsigned last_gap;
    logic [63:0] release_at;
    logic [63:0] nak_end;
    hdr_t        hdr;
    int          next_index;
    seq_t        seq;
    cfg_replay_timeout    = 4000;
    u_peer.replay_timeout = 6000;
    bring_up();

    // DUT sequence to 962 with every flit acknowledged
    base     = seq_t'(SEQ_MOD - WINDOW + 2);
    last_gap = SEQ_MOD;
    forever begin
      gap = seq_dist(base, u_peer.dut_wire_next);
      if (gap == 0) break;
      if (gap > last_gap) fail("DUT sequence passed 962 while advancing");
      last_gap = gap;
      if (gap > 40) for (int unsigned i = 0; i < gap - 32; i++) send_to_dut(SLOTS);
      else send_to_dut(SLOTS);
      `WAIT_UNTIL(drained(), DRAIN_LIMIT, "delivery while advancing the sequence")
    end
    `WAIT_UNTIL(u_peer.reported_ack == seq_t'(base - 1'b1), 2000, "the ACK of flit 961")
    wait_cycles(40);

    // Window 962 to 1023, 0 and 1, flit 0 lost
    u_peer.ack_hold = 1'b1;
    u_peer.nak_hold = 1'b1;
    u_peer.discard_rx('0, 1);
    for (int i = 0; i < WINDOW + 4; i++) send_to_dut(SLOTS);
    `WAIT_UNTIL(u_peer.dut_wire_next == 2, 4000, "the DUT window to fill across the wrap")
    wait_cycles(100);
    if (u_peer.dut_wire_next != 2)
      fail($sformatf("DUT sent new flit %0d beyond the full window", u_peer.dut_wire_next - 1));

    // ACK 1023 and NAK offset 1 in one header
    release_at        = cycle;
    u_peer.ack_hold   = 1'b0;
    u_peer.nak_hold   = 1'b0;
    u_peer.report_now = 1'b1;
    drain();
    nak_end = '0;
    foreach (u_peer.peer_log[i])
      if (nak_end == 0 && u_peer.peer_log[i].start_cycle > release_at &&
          u_peer.peer_log[i].hdr.ftype != FLIT_INIT) begin
        hdr     = u_peer.peer_log[i].hdr;
        nak_end = u_peer.peer_log[i].end_cycle;
      end
    if (nak_end == 0 || hdr.ack != 10'd1023 || hdr.nak != 1)
      fail($sformatf("release header %s, expected ACK 1023 NAK 1", u_peer.describe(hdr)));

    // Flit 0 retransmitted first and alone
    next_index = -1;
    foreach (u_peer.dut_log[i])
      if (next_index < 0 && u_peer.dut_log[i].start_cycle > nak_end &&
          u_peer.dut_log[i].hdr.ftype == FLIT_PAYLOAD)
        next_index = i;
    if (next_index < 0) fail("no DUT payload flit after the NAK");
    if (u_peer.dut_log[next_index].is_new || u_peer.dut_log[next_index].hdr.seq != 0)
      fail($sformatf("first DUT payload flit after the NAK is %s flit %0d, not flit 0 again",
                     u_peer.dut_log[next_index].is_new ? "new" : "retransmitted",
                     u_peer.dut_log[next_index].hdr.seq));
    for (int unsigned d = 0; d < WINDOW; d++) begin
      seq = base + seq_t'(d);
      if (u_peer.dut_sent[int'(seq)] != ((seq == 0) ? 2 : 1))
        fail($sformatf("flit %0d sent %0d times", seq, u_peer.dut_sent[int'(seq)]));
    end
    expect_counter(CNT_TX_REPLAY, 1, 1, "TX_REPLAY");
    expect_counter(CNT_REPLAY_TIMEOUT, 0, 0, "REPLAY_TIMEOUT");
    finish_test($sformatf("retransmission of flit 0 started %0d cycles after the NAK",
                          u_peer.dut_log[next_index].start_cycle - nak_end));
  endtask

  task automatic test_ctrl_seq();
    logic [63:0] dut_first_start;
    logic [63:0] dut_last_end;
    seq_t        dut_last;
    int unsigned leading;
    int unsigned trailing;
    bring_up();

    // Peer sends flits 0 to 2, DUT sends nothing
    for (int i = 0; i < 3; i++) send_to_peer(SLOTS);
    drain();

    // DUT sends its own flits, then reports a further peer flit
    for (int i = 0; i < 3; i++) send_to_dut(SLOTS);
    drain();
    send_to_peer(SLOTS);
    drain();

    dut_first_start = '0;
    dut_last_end    = '0;
    foreach (u_peer.dut_log[i])
      if (u_peer.dut_log[i].hdr.ftype == FLIT_PAYLOAD) begin
        if (dut_first_start == 0) dut_first_start = u_peer.dut_log[i].start_cycle;
        dut_last_end = u_peer.dut_log[i].end_cycle;
        dut_last     = u_peer.dut_log[i].hdr.seq;
      end
    if (dut_first_start == 0) fail("DUT sent no payload flit");
    leading = 0;
    trailing  = 0;
    foreach (u_peer.dut_log[i]) begin
      if (u_peer.dut_log[i].hdr.ftype == FLIT_INIT) continue;
      if (u_peer.dut_log[i].hdr.nak != 0)
        fail($sformatf("DUT sent NAK offset %0d", u_peer.dut_log[i].hdr.nak));
      if (u_peer.dut_log[i].hdr.ftype != FLIT_CONTROL) continue;
      if (u_peer.dut_log[i].start_cycle < dut_first_start) begin
        if (u_peer.dut_log[i].hdr.seq != 10'd1023)
          fail($sformatf("DUT control flit sequence %0d before its first payload flit",
                         u_peer.dut_log[i].hdr.seq));
        leading++;
      end else if (u_peer.dut_log[i].start_cycle > dut_last_end) begin
        if (u_peer.dut_log[i].hdr.seq != dut_last)
          fail($sformatf("DUT control flit sequence %0d after its last flit %0d",
                         u_peer.dut_log[i].hdr.seq, dut_last));
        trailing++;
      end
    end
    if (leading == 0) fail("no DUT control flit before its first payload flit");
    if (trailing == 0) fail("no DUT control flit after its last payload flit");
    foreach (u_peer.peer_log[i])
      if (u_peer.peer_log[i].hdr.ftype != FLIT_INIT && u_peer.peer_log[i].hdr.nak != 0)
        fail("peer sent a NAK");
    if (u_peer.gap_log.size() != 0) fail("peer saw a gap in the DUT flits");
    finish_test($sformatf("%0d DUT control flits with sequence 1023, %0d with sequence %0d",
                          leading, trailing, dut_last));
  endtask

  // The DUT is reset between its init flit with seen set and the peer's answer
  task automatic test_old_session_init();
    logic [63:0] release_at;
    logic [63:0] restart_at;
    logic [63:0] up_at;
    int unsigned old_payload;
    int unsigned slots_at_reset;

    // The peer loses init flits with seen clear, so the DUT sends one with seen set
    u_peer.ignore_unseen = 1'b1;
    u_peer.answer_delay  = RESET_CYCLES + 16;
    for (int i = 0; i < 24; i++) send_to_peer(SLOTS);
    rst_n = 1'b0;
    wait_cycles(RESET_CYCLES);
    @(negedge clk);
    rst_n = 1'b1;
    configure();
    `WAIT_UNTIL(u_peer.is_up(), BRING_UP_LIMIT, "the peer to go up on the DUT init flit")
    if (u_peer.dut_log[u_peer.dut_log.size() - 1].hdr.pmsg[1:0] != 2'b01)
      fail("the peer went up on a DUT flit other than an init flit with seen set and up clear");

    // DUT reset before the answer and the old-session payload arrive
    reset_dut(RESET_CYCLES);
    release_at     = cycle;
    slots_at_reset = sink_slots;
    configure();
    wait_cycles(200);
    u_peer.ignore_unseen = 1'b0;
    `WAIT_UNTIL(!u_peer.is_up(), 2000, "the peer to restart on the DUT init flit")
    restart_at = cycle;
    forbid_old_session();
    old_payload = peer_payload_between(release_at, restart_at);
    if (old_payload == 0) fail("no old-session payload flit reached the DUT");

    watch_quiet(release_at, up_at);
    if (sink_slots != slots_at_reset) fail("DUT delivered slots before the new session");
    wait_link_up();
    check_new_session(release_at, 0, 2);
    expect_counter(CNT_LINK_UP, 1, 1, "LINK_UP");
    expect_counter(CNT_PEER_RESET, 0, 0, "PEER_RESET");
    for (int i = 0; i < 5; i++) begin
      send_to_dut(rand_range(1, MSG_MAX_SLOTS));
      send_to_peer(SLOTS);
    end
    finish_test($sformatf("%0d old-session payload flits ignored, up %0d cycles after the reset",
                          old_payload, up_at - release_at));
  endtask

  // The DUT is reset briefly under traffic in both directions
  task automatic test_dut_reset();
    logic [63:0] release_at;
    logic [63:0] up_at;
    int unsigned peer_ups;
    int unsigned slots_at_reset;
    int unsigned old_payload;
    int unsigned target;
    logic [63:0] restart_at;
    bring_up();
    feed_traffic();
    `WAIT_UNTIL(u_peer.tx_new_total >= 40 && u_peer.dut_new_total >= 40, 8000, "traffic")
    wait_cycles(rand_range(0, 64));

    // Reset of three cycles, with the first DUT init flit lost on the channel
    peer_ups = u_peer.link_ups;
    @(negedge clk);
    lose_dut_messages();
    u_peer.ignore_unseen = 1'b1;
    rst_n = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    rst_n          = 1'b1;
    release_at     = cycle;
    slots_at_reset = sink_slots;
    configure();
    wait_cycles(150);
    u_peer.ignore_unseen = 1'b0;
    `WAIT_UNTIL(!u_peer.is_up(), 2000, "the peer to restart on the DUT init flit")
    restart_at = cycle;
    forbid_old_session();
    old_payload = peer_payload_between(release_at, restart_at);

    watch_quiet(release_at, up_at);
    if (sink_slots != slots_at_reset) fail("DUT delivered slots before the new session");
    wait_link_up();
    check_new_session(release_at, peer_ups, 1);
    expect_counter(CNT_LINK_UP, 1, 1, "LINK_UP");
    expect_counter(CNT_PEER_RESET, 0, 0, "PEER_RESET");

    // Traffic in the new session
    target = u_peer.tx_new_total + 40;
    `WAIT_UNTIL(u_peer.tx_new_total >= target, 8000, "traffic in the new session")
    feed_stop = 1'b1;
    finish_test($sformatf("%0d old-session payload flits after the reset, up %0d cycles after it",
                          old_payload, up_at - release_at));
  endtask

  // ===========================================================================
  // Tagged width codes
  // ===========================================================================
  task automatic test_width_stale_ack();
    logic [63:0]       mark;
    logic [63:0]       held_at;
    logic [PMSG_W-1:0] codes[$];
    logic [63:0]       ends[$];
    int unsigned       changes;
    int unsigned       requests;
    int unsigned       target;
    int unsigned       third;
    bit                tag;
    cfg_width_timeout = 300;
    bring_up();
    settle_width();
    target = (link_lanes == 2) ? 4 : link_lanes / 2;
    third  = third_width(link_lanes, target);

    // At x2 the width is already in force at link-up, so a request there is optional
    dut_pmsgs(0, codes, ends);
    if (codes.size() == 0 ? link_lanes != 2 : codes[0] != width_code(1'b0, 1'b0, link_lanes))
      fail($sformatf("first DUT width request after link-up is not REQ_X%0d with tag 0",
                     link_lanes));
    tag = next_request_tag();
    read_counter(CNT_WIDTH_CHANGE, changes);

    // Acknowledges with no request outstanding
    mark = cycle;
    u_peer.send_pmsg(width_code(1'b1, 1'b0, target));
    u_peer.send_pmsg(width_code(1'b1, 1'b1, target));
    u_peer.send_pmsg(width_code(1'b1, 1'b1, third));
    wait_cycles(width_window());
    some_traffic();
    if (dut_flits_at_other_width(mark, cycle, link_lanes) != 0)
      fail("DUT changed width on an acknowledge with no request outstanding");
    expect_width(link_lanes, 1'b0, "acknowledges with no request");

    // Request of the target width, answered with the wrong tag or width
    u_peer.width_hold = 1'b1;
    mark = cycle;
    apb_write(REG_CTRL, ctrl_width(target));
    `WAIT_UNTIL(u_peer.held_requests.size() > 0, 2000, "the DUT width request")
    if (u_peer.held_requests[0] != width_code(1'b0, tag, target))
      fail($sformatf("DUT width request code %0d, expected %0d (x%0d, tag %0b)",
                     u_peer.held_requests[0], width_code(1'b0, tag, target), target, tag));
    held_at = cycle;
    u_peer.send_pmsg(width_code(1'b1, !tag, target));
    u_peer.send_pmsg(width_code(1'b1, tag, third));
    u_peer.send_pmsg(width_code(1'b1, tag, link_lanes));
    wait_cycles(2 * cfg_width_timeout);
    some_traffic();
    if (dut_flits_at_other_width(mark, cycle, link_lanes) != 0)
      fail("DUT changed width on an acknowledge with the wrong tag or width");
    expect_width(link_lanes, 1'b1, "acknowledges with the wrong tag or width");
    requests = u_peer.held_requests.size();
    foreach (u_peer.held_requests[i])
      if (u_peer.held_requests[i] != width_code(1'b0, tag, target))
        fail($sformatf("DUT repeated its request with code %0d", u_peer.held_requests[i]));
    if (requests < 2) fail("DUT did not repeat its request after the width timeout");

    // Matching acknowledge
    mark = cycle;
    u_peer.release_width_answers();
    `WAIT_UNTIL(u_peer.dut_wire_lanes == target && u_peer.tx_lanes == target, 2000,
                $sformatf("the switch to x%0d", target))
    some_traffic();
    expect_width(target, 1'b0, "matching acknowledge");
    expect_counter(CNT_WIDTH_CHANGE, changes + 1, changes + 1, "WIDTH_CHANGE");

    // Acknowledges after the request completed
    mark = cycle;
    u_peer.send_pmsg(width_code(1'b1, tag, target));
    u_peer.send_pmsg(width_code(1'b1, 1'b0, link_lanes));
    u_peer.send_pmsg(width_code(1'b1, 1'b1, link_lanes));
    wait_cycles(width_window());
    some_traffic();
    if (dut_flits_at_other_width(mark, cycle, target) != 0)
      fail("DUT changed width on an acknowledge after its request completed");
    expect_width(target, 1'b0, "acknowledges after completion");
    expect_counter(CNT_WIDTH_CHANGE, changes + 1, changes + 1, "WIDTH_CHANGE");
    finish_test($sformatf("%0d DUT requests for x%0d before the matching acknowledge", requests,
                          target));
  endtask

  // The peer requests the narrowest width other than the link width and the
  // DUT then the next wider one, so the late repeat is the narrower request
  task automatic test_width_repeat();
    logic [63:0]       mark;
    logic [PMSG_W-1:0] codes[$];
    logic [63:0]       ends[$];
    int unsigned       changes;
    int unsigned       acks;
    int unsigned       requests;
    int unsigned       peer_width;
    int unsigned       dut_width;
    bit                peer_tag;
    bit                tag;
    cfg_width_timeout = 300;
    bring_up();
    settle_width();
    peer_width = (link_lanes == 2) ? 4 : 2;
    dut_width  = 2 * peer_width;
    read_counter(CNT_WIDTH_CHANGE, changes);

    // Peer request with tag 0
    mark = cycle;
    u_peer.request_width(peer_width);
    peer_tag = u_peer.request_tag;
    `WAIT_UNTIL(u_peer.tx_lanes == peer_width && u_peer.dut_wire_lanes == peer_width, 2000,
                $sformatf("the switch to x%0d", peer_width))
    dut_pmsgs(mark, codes, ends);
    if (codes.size() == 0 || codes[0] != width_code(1'b1, peer_tag, peer_width))
      fail($sformatf("DUT answered the x%0d request with code %0d, expected %0d", peer_width,
                     codes.size() ? codes[0] : 0, width_code(1'b1, peer_tag, peer_width)));
    some_traffic();
    expect_width(peer_width, 1'b0, "peer request");
    expect_counter(CNT_WIDTH_CHANGE, changes + 1, changes + 1, "WIDTH_CHANGE");

    // Repeat of the answered request
    mark = cycle;
    u_peer.send_pmsg(width_code(1'b0, peer_tag, peer_width));
    wait_cycles(width_window());
    some_traffic();
    dut_pmsgs(mark, codes, ends);
    if (codes.size() != 1 || codes[0] != width_code(1'b1, peer_tag, peer_width))
      fail($sformatf("DUT sent %0d power messages after the repeat, expected one ACK of x%0d",
                     codes.size(), peer_width));
    if (dut_flits_at_other_width(mark, cycle, peer_width) != 0)
      fail("DUT changed width on the repeated request");
    expect_counter(CNT_WIDTH_CHANGE, changes + 1, changes + 1, "WIDTH_CHANGE");

    // Late repeat while the DUT request is outstanding
    tag = next_request_tag();
    u_peer.width_hold = 1'b1;
    mark = cycle;
    apb_write(REG_CTRL, ctrl_width(dut_width));
    `WAIT_UNTIL(u_peer.held_requests.size() > 0, 2000, "the DUT width request")
    if (u_peer.held_requests[0] != width_code(1'b0, tag, dut_width))
      fail($sformatf("DUT width request code %0d, expected %0d (x%0d, tag %0b)",
                     u_peer.held_requests[0], width_code(1'b0, tag, dut_width), dut_width, tag));
    u_peer.send_pmsg(width_code(1'b0, peer_tag, peer_width));
    wait_cycles(2 * cfg_width_timeout);
    some_traffic();
    dut_pmsgs(mark, codes, ends);
    acks     = 0;
    requests = 0;
    foreach (codes[i]) begin
      if (codes[i] == width_code(1'b1, peer_tag, peer_width)) acks++;
      else if (codes[i] == width_code(1'b0, tag, dut_width)) requests++;
      else fail($sformatf("DUT sent power message %0d during its x%0d request", codes[i],
                          dut_width));
    end
    if (acks != 1) fail($sformatf("DUT acknowledged the late repeat %0d times", acks));
    if (requests < 2)
      fail($sformatf("DUT dropped its x%0d request on the late repeat", dut_width));
    if (dut_flits_at_other_width(mark, cycle, peer_width) != 0)
      fail("DUT changed width on the late repeat");
    expect_width(peer_width, 1'b1, "late repeat");

    // Peer answers the DUT request
    u_peer.release_width_answers();
    `WAIT_UNTIL(u_peer.dut_wire_lanes == dut_width && u_peer.tx_lanes == dut_width, 2000,
                $sformatf("the switch to x%0d", dut_width))
    some_traffic();
    expect_width(dut_width, 1'b0, $sformatf("x%0d acknowledged", dut_width));
    expect_counter(CNT_WIDTH_CHANGE, changes + 2, changes + 2, "WIDTH_CHANGE");
    finish_test($sformatf("%0d DUT requests for x%0d across the late repeat", requests,
                          dut_width));
  endtask

  // ===========================================================================
  // Corner cases of the requirements
  // ===========================================================================
  function automatic int unsigned peer_sent(seq_t seq);
    int unsigned count;
    count = 0;
    foreach (u_peer.peer_log[i])
      if (u_peer.peer_log[i].hdr.ftype == FLIT_PAYLOAD && u_peer.peer_log[i].hdr.seq == seq) count++;
    return count;
  endfunction

  function automatic int unsigned dut_sent_count(seq_t seq);
    return u_peer.dut_sent.exists(int'(seq)) ? u_peer.dut_sent[int'(seq)] : 0;
  endfunction

  // Start cycles of the DUT headers that NAK a flit
  function automatic void dut_nak_starts(seq_t seq, output logic [63:0] starts[$]);
    starts.delete();
    foreach (u_peer.dut_log[i])
      if (u_peer.dut_log[i].hdr.ftype != FLIT_INIT && u_peer.dut_log[i].hdr.nak != 0 &&
          seq_t'(u_peer.dut_log[i].hdr.ack + u_peer.dut_log[i].hdr.nak) == seq)
        starts.push_back(u_peer.dut_log[i].start_cycle);
  endfunction

  // One peer header retires DUT flits and NAKs a later one, named relative to
  // the ACK of that header. None of the retired flits may be sent again.
  task automatic test_ack_nak_header();
    int unsigned offsets[2] = '{1, 3};
    seq_t        base;
    seq_t        acked;
    seq_t        named;
    logic [63:0] sent_at;
    logic [63:0] release_at;
    logic [63:0] nak_end;
    hdr_t        hdr;
    int          next_index;
    int unsigned replays;
    int unsigned lost;
    cfg_replay_timeout    = 4000;
    u_peer.replay_timeout = 6000;
    bring_up();
    for (int i = 0; i < 3; i++) send_to_dut(SLOTS);
    drain();
    lost = 0;

    foreach (offsets[k]) begin
      base  = u_peer.dut_wire_next;
      acked = base + 3;
      named = acked + seq_t'(offsets[k]);

      // Eight DUT flits, the named one lost, and with offset 3 the first after the ACK too
      u_peer.ack_hold = 1'b1;
      u_peer.nak_hold = 1'b1;
      u_peer.discard_rx(named, 1);
      lost++;
      if (offsets[k] != 1) begin
        u_peer.discard_rx(acked + 1'b1, 1);
        lost++;
      end
      sent_at = cycle;
      for (int i = 0; i < 8; i++) send_to_dut(SLOTS);
      `WAIT_UNTIL(u_peer.dut_wire_next == seq_t'(base + 8), 4000, "eight DUT flits")
      wait_cycles(100);

      // ACK of the first four and the NAK in one header
      if (offsets[k] != 1) u_peer.send_nak(named);
      release_at        = cycle;
      u_peer.ack_hold   = 1'b0;
      u_peer.nak_hold   = 1'b0;
      u_peer.report_now = 1'b1;
      drain();
      nak_end = '0;
      foreach (u_peer.peer_log[i])
        if (nak_end == 0 && u_peer.peer_log[i].start_cycle > release_at &&
            u_peer.peer_log[i].hdr.ftype != FLIT_INIT) begin
          hdr     = u_peer.peer_log[i].hdr;
          nak_end = u_peer.peer_log[i].end_cycle;
        end
      if (nak_end == 0 || hdr.ack != acked || hdr.nak != offsets[k])
        fail($sformatf("release header %s, expected ACK %0d NAK %0d", u_peer.describe(hdr), acked,
                       offsets[k]));

      // The named flit goes again first, the retired ones never
      next_index = -1;
      foreach (u_peer.dut_log[i])
        if (next_index < 0 && u_peer.dut_log[i].start_cycle > nak_end &&
            u_peer.dut_log[i].hdr.ftype == FLIT_PAYLOAD)
          next_index = i;
      if (next_index < 0) fail("no DUT payload flit after the NAK");
      if (u_peer.dut_log[next_index].is_new || u_peer.dut_log[next_index].hdr.seq != named)
        fail($sformatf("first DUT payload flit after ACK %0d NAK %0d is flit %0d, not flit %0d again",
                       acked, offsets[k], u_peer.dut_log[next_index].hdr.seq, named));
      if (u_peer.dut_log[next_index].start_cycle - nak_end > nak_reaction())
        fail($sformatf("retransmission of flit %0d started %0d cycles after the NAK", named,
                       u_peer.dut_log[next_index].start_cycle - nak_end));
      for (int unsigned d = 0; d < 8; d++) begin
        seq_t seq;
        int unsigned expected;
        seq      = base + seq_t'(d);
        expected = (seq == named || (offsets[k] != 1 && seq == seq_t'(acked + 1'b1))) ? 2 : 1;
        if (dut_sent_count(seq) != expected)
          fail($sformatf("flit %0d sent %0d times, expected %0d", seq, dut_sent_count(seq),
                         expected));
      end
      $display("%s: ACK %0d with NAK offset %0d, flit %0d sent again %0d cycles later", test_name,
               acked, offsets[k], named, u_peer.dut_log[next_index].start_cycle - nak_end);
    end
    read_counter(CNT_TX_REPLAY, replays);
    if (replays != lost) fail($sformatf("counter TX_REPLAY is %0d, expected %0d", replays, lost));
    expect_counter(CNT_REPLAY_TIMEOUT, 0, 0, "REPLAY_TIMEOUT");
    finish_test();
  endtask

  // The DUT payload flit that carries the ACK of a peer flit is lost and NAKed
  // by a later peer flit. Its retransmission carries the ACK of that later flit.
  task automatic test_nak_ack_carrier();
    seq_t        target;
    seq_t        carrier;
    hdr_t        lost_hdr;
    hdr_t        retx_hdr;
    bit          retx_seen;
    bit          naked;
    int          first_index;
    cfg_replay_timeout    = 4000;
    u_peer.replay_timeout = 6000;
    bring_up();

    // The DUT sends payload flits back to back
    feed_stop = 1'b0;
    fork
      while (!feed_stop) begin
        if (src_queue.size() < 48) send_to_dut(MSG_MAX_SLOTS);
        @(posedge clk);
      end
    join_none
    wait_cycles(400);

    target = u_peer.tx_next;
    u_peer.lose_ack_carrier(target);
    send_to_peer(SLOTS);
    `WAIT_UNTIL(u_peer.carrier_lost, 2000, "a DUT flit with the ACK of the peer flit")
    lost_hdr = u_peer.carrier_hdr;
    if (lost_hdr.ftype != FLIT_PAYLOAD)
      fail("the first DUT header with the ACK was a control flit, not a payload flit");
    carrier = lost_hdr.seq;

    // Two more peer flits, which carry the NAK and move the DUT ACK on
    send_to_peer(SLOTS);
    send_to_peer(SLOTS);
    `WAIT_UNTIL(dut_sent_count(carrier) >= 2, 2000, "the retransmission of the lost flit")
    wait_cycles(200);
    feed_stop = 1'b1;
    drain();

    // The lost flit was the first to carry the ACK
    first_index = -1;
    foreach (u_peer.dut_log[i])
      if (first_index < 0 && u_peer.dut_log[i].hdr.ftype != FLIT_INIT &&
          u_peer.dut_log[i].start_cycle > u_peer.up_cycle &&
          seq_dist(u_peer.dut_log[i].hdr.ack, target) < WINDOW)
        first_index = i;
    if (first_index < 0 || !u_peer.dut_log[first_index].faulted)
      fail("the lost flit was not the first DUT header with the ACK");

    // NAK, one retransmission, fresh fields
    naked = 1'b0;
    foreach (u_peer.peer_log[i])
      if (u_peer.peer_log[i].hdr.ftype != FLIT_INIT && u_peer.peer_log[i].hdr.nak != 0 &&
          seq_t'(u_peer.peer_log[i].hdr.ack + u_peer.peer_log[i].hdr.nak) == carrier)
        naked = 1'b1;
    if (!naked) fail($sformatf("peer never NAKed the lost flit %0d", carrier));
    if (dut_sent_count(carrier) != 2)
      fail($sformatf("flit %0d sent %0d times, expected 2", carrier, dut_sent_count(carrier)));
    retx_seen = 1'b0;
    foreach (u_peer.dut_log[i])
      if (!retx_seen && u_peer.dut_log[i].hdr.ftype == FLIT_PAYLOAD && !u_peer.dut_log[i].is_new &&
          u_peer.dut_log[i].hdr.seq == carrier) begin
        retx_seen = 1'b1;
        retx_hdr  = u_peer.dut_log[i].hdr;
      end
    if (!retx_seen) fail("retransmission of the lost flit not seen");
    if (seq_dist(retx_hdr.ack, lost_hdr.ack) < 1 || seq_dist(retx_hdr.ack, lost_hdr.ack) > 2)
      fail($sformatf("retransmission carries ACK %0d, the lost header ACK %0d, and a later peer flit carried the NAK",
                     retx_hdr.ack, lost_hdr.ack));
    if (peer_sent(target) != 1)
      fail($sformatf("peer flit %0d sent %0d times", target, peer_sent(target)));
    expect_counter(CNT_TX_REPLAY, 1, 1, "TX_REPLAY");
    expect_counter(CNT_REPLAY_TIMEOUT, 0, 0, "REPLAY_TIMEOUT");
    expect_counter(CNT_DUP, 0, 0, "DUP");
    finish_test($sformatf("flit %0d lost with ACK %0d, sent again with ACK %0d", carrier,
                          lost_hdr.ack, retx_hdr.ack));
  endtask

  // A retransmission with one symbol error in every codeword is corrected
  task automatic test_replay_corrected();
    seq_t        target;
    logic [63:0] starts[$];
    u_peer.replay_timeout = 6000;
    bring_up();
    target = u_peer.tx_next + 1;
    u_peer.drop_payload(target);
    u_peer.correctable_payload(target);
    for (int i = 0; i < 8; i++) send_to_peer(MSG_MAX_SLOTS);
    drain();
    if (peer_sent(target) != 2)
      fail($sformatf("flit %0d sent %0d times, expected 2", target, peer_sent(target)));
    dut_nak_starts(target, starts);
    if (starts.size() != 1) fail($sformatf("flit %0d NAKed %0d times, expected once", target,
                                           starts.size()));
    for (int unsigned cw = 0; cw < 3; cw++)
      expect_counter(CNT_FEC_CORR0 + cw, 1, 1, $sformatf("FEC_CORR%0d", cw));
    expect_counter(CNT_FEC_UNCORR, 0, 0, "FEC_UNCORR");
    expect_counter(CNT_CRC_FAIL, 0, 0, "CRC_FAIL");
    expect_counter(CNT_DUP, 0, 0, "DUP");
    finish_test();
  endtask

  // Retransmissions lost again: an uncorrectable one and a miscorrected one
  // from the peer, recovered by the DUT NAK timeout, and a DUT retransmission
  // lost on the wire, recovered by the peer NAK timeout
  task automatic test_replay_discarded();
    localparam int unsigned NAK_TIMEOUT = 256;
    localparam int unsigned DUT_LOSSES  = 2;
    seq_t        lost[2];
    seq_t        dut_target;
    logic [63:0] starts[$];
    int unsigned gap;
    int unsigned copies;
    int unsigned dropped;
    hdr_t        hdr;
    string       note;
    cfg_replay_timeout    = 4000;
    u_peer.replay_timeout = 6000;
    bring_up();
    lost[0]    = u_peer.tx_next + 1;
    lost[1]    = u_peer.tx_next + 4;
    dut_target = u_peer.dut_wire_next + 2;
    u_peer.drop_payload(lost[0]);
    u_peer.uncorrectable_payload(lost[0]);
    u_peer.drop_payload(lost[1]);
    u_peer.miscorrect_payload(lost[1]);
    u_peer.discard_rx(dut_target, DUT_LOSSES);
    for (int i = 0; i < 10; i++) begin
      send_to_peer(MSG_MAX_SLOTS);
      send_to_dut(MSG_MAX_SLOTS);
    end
    drain();

    note = "";
    foreach (lost[k]) begin
      if (peer_sent(lost[k]) != 3)
        fail($sformatf("flit %0d sent %0d times, expected 3", lost[k], peer_sent(lost[k])));

      // A NAK carried by a discarded copy of the DUT flit is lost with it,
      // and the NAK timeout sends it again
      dut_nak_starts(lost[k], starts);
      copies  = 0;
      dropped = 0;
      foreach (u_peer.dut_log[i]) begin
        hdr = u_peer.dut_log[i].hdr;
        if (hdr.ftype != FLIT_PAYLOAD || hdr.seq != dut_target) continue;
        copies++;
        if (copies <= DUT_LOSSES && hdr.nak != 0 && seq_t'(hdr.ack + hdr.nak) == lost[k])
          dropped++;
      end
      if (starts.size() != 2 + dropped)
        fail($sformatf("flit %0d NAKed %0d times with %0d NAKs lost, expected twice", lost[k],
                       starts.size(), dropped));
      for (int unsigned n = 1; n < starts.size(); n++) begin
        gap = starts[n] - starts[n-1];
        if (gap + timer_early() < NAK_TIMEOUT || gap > NAK_TIMEOUT + timer_slack())
          fail($sformatf("flit %0d NAKed again %0d cycles after its last NAK, %0d to %0d at x%0d",
                         lost[k], gap, NAK_TIMEOUT - timer_early(), NAK_TIMEOUT + timer_slack(),
                         link_lanes));
        note = {note, $sformatf(" flit %0d NAKed again after %0d cycles;", lost[k], gap)};
      end
    end
    if (u_peer.miscorrections != 1) fail("no miscorrecting pattern was injected");
    expect_counter(CNT_FEC_UNCORR, 1, 1, "FEC_UNCORR");
    expect_counter(CNT_CRC_FAIL, 1, 1, "CRC_FAIL");

    if (dut_sent_count(dut_target) != 3)
      fail($sformatf("DUT flit %0d sent %0d times, expected 3", dut_target,
                     dut_sent_count(dut_target)));
    expect_counter(CNT_TX_REPLAY, 2, 2, "TX_REPLAY");
    expect_counter(CNT_REPLAY_TIMEOUT, 0, 0, "REPLAY_TIMEOUT");
    finish_test(note);
  endtask

  // ===========================================================================
  // NAK at the largest offset
  // ===========================================================================
  localparam logic [11:0] REG_NAK_TIMEOUT  = 12'h020;
  localparam int unsigned LONG_NAK_TIMEOUT = 4000;
  localparam int unsigned WRAP_START       = 1000;

  function automatic int unsigned peer_sent_after(logic [63:0] from_cycle, seq_t seq);
    int unsigned count;
    count = 0;
    foreach (u_peer.peer_log[i])
      if (u_peer.peer_log[i].start_cycle > from_cycle &&
          u_peer.peer_log[i].hdr.ftype == FLIT_PAYLOAD && u_peer.peer_log[i].hdr.seq == seq)
        count++;
    return count;
  endfunction

  // Peer header with a NAK offset that the peer model never builds itself
  function automatic void send_raw_nak(nak_t offset);
    hdr_t hdr;
    hdr = make_hdr(FLIT_CONTROL, u_peer.tx_last_new, u_peer.reported_ack, offset,
                   u_peer.reported_credit, PMSG_NONE, slot_idx_t'(NO_FIRST), '0);
    u_peer.raw_queue.push_back(build_flit(hdr, '0));
  endfunction

  // Every peer flit before first delivered, and its credit back
  task automatic advance_peer_seq(seq_t first);
    int unsigned gap;
    gap = seq_dist(first, u_peer.tx_next);
    for (int unsigned i = 0; i < gap; i++) send_to_peer(SLOTS);
    drain();
    if (u_peer.tx_next != first)
      fail($sformatf("peer sequence at %0d, expected %0d", u_peer.tx_next, first));
    `WAIT_UNTIL(u_peer.tx_credit() == CREDITS_INIT, 2000, "the credits of the delivered flits")
  endtask

  // Every DUT flit before first acknowledged
  task automatic advance_dut_seq(seq_t first);
    int unsigned gap;
    int unsigned last_gap;
    last_gap = SEQ_MOD;
    forever begin
      gap = seq_dist(first, u_peer.dut_wire_next);
      if (gap == 0) break;
      if (gap > last_gap) fail($sformatf("DUT sequence passed %0d while advancing", first));
      last_gap = gap;
      if (gap > 8) for (int unsigned i = 0; i < gap - 8; i++) send_to_dut(SLOTS);
      else send_to_dut(SLOTS);
      `WAIT_UNTIL(drained(), DRAIN_LIMIT, "delivery while advancing the sequence")
    end
    `WAIT_UNTIL(u_peer.reported_ack == seq_t'(first - 1'b1), 2000, "the ACK of the last flit")
    wait_cycles(40);
  endtask

  // The DUT loses the first and last flit of a full window. Once the first is
  // NAKed, a peer control flit shows the last, which the DUT must NAK at
  // offset 64 with its ACK still before the first.
  task automatic offset64_rx_episode(output string note);
    seq_t        ack;
    seq_t        first;
    seq_t        last;
    logic [63:0] start_at;
    logic [63:0] release_at;
    logic [63:0] shown_end;
    logic [63:0] first_nak;
    logic [63:0] last_nak;
    hdr_t        hdr;
    ack      = u_peer.tx_next - 1'b1;
    first    = u_peer.tx_next;
    last     = ack + seq_t'(WINDOW);
    start_at = cycle;
    if (u_peer.tx_credit() != CREDITS_INIT) fail("peer starts the window without 64 credits");

    // Window of 64 peer flits, the first and last uncorrectable
    u_peer.uncorrectable_payload(first);
    u_peer.uncorrectable_payload(last);
    u_peer.replay_hold = 1'b1;
    for (int i = 0; i < WINDOW; i++) send_to_peer(SLOTS);
    `WAIT_UNTIL(u_peer.tx_last_new == last && peer_sent_after(start_at, last) == 1, 4000,
                $sformatf("peer flit %0d", last))
    u_peer.report_now = 1'b1;
    `WAIT_UNTIL(u_peer.dut_naks.exists(int'(last)), 1000,
                $sformatf("a DUT NAK of flit %0d at offset 64 after ACK %0d", last, ack))
    wait_cycles(100);

    // Control flit that showed the last flit
    shown_end = '0;
    foreach (u_peer.peer_log[i])
      if (shown_end == 0 && u_peer.peer_log[i].start_cycle > start_at &&
          u_peer.peer_log[i].hdr.ftype == FLIT_CONTROL && u_peer.peer_log[i].hdr.seq == last)
        shown_end = u_peer.peer_log[i].end_cycle;
    if (shown_end == 0) fail($sformatf("no peer control flit with sequence %0d", last));

    // DUT headers while the retransmissions are held
    release_at = cycle;
    first_nak  = '0;
    last_nak   = '0;
    foreach (u_peer.dut_log[i]) begin
      hdr = u_peer.dut_log[i].hdr;
      if (u_peer.dut_log[i].start_cycle <= start_at || hdr.ftype == FLIT_INIT) continue;
      if (hdr.ack != ack) fail($sformatf("DUT ACK %0d with flit %0d missing", hdr.ack, first));
      if (hdr.nak == 0) continue;
      if (hdr.nak == 1 && first_nak == 0) first_nak = u_peer.dut_log[i].start_cycle;
      else if (hdr.nak == nak_t'(WINDOW) && last_nak == 0)
        last_nak = u_peer.dut_log[i].start_cycle;
      else fail($sformatf("DUT header %s, only one NAK each of offsets 1 and 64 expected",
                          u_peer.describe(hdr)));
    end
    if (first_nak == 0) fail($sformatf("DUT never NAKed flit %0d at offset 1", first));
    if (last_nak == 0) fail($sformatf("DUT never NAKed flit %0d at offset 64", last));
    if (last_nak < first_nak) fail("DUT NAKed the last flit of the window before the first");
    if (last_nak < shown_end) fail("DUT NAKed the last flit before the control flit showed it");

    // Retransmissions delivered in order
    u_peer.replay_hold = 1'b0;
    drain();
    for (int unsigned d = 1; d <= WINDOW; d++) begin
      seq_t seq;
      seq = ack + seq_t'(d);
      if (peer_sent_after(start_at, seq) != ((seq == first || seq == last) ? 2 : 1))
        fail($sformatf("peer flit %0d sent %0d times", seq, peer_sent_after(start_at, seq)));
    end
    foreach (u_peer.dut_log[i])
      if (u_peer.dut_log[i].start_cycle > release_at && u_peer.dut_log[i].hdr.ftype != FLIT_INIT &&
          u_peer.dut_log[i].hdr.nak != 0)
        fail($sformatf("DUT header %s after the retransmissions",
                       u_peer.describe(u_peer.dut_log[i].hdr)));
    note = $sformatf("ACK %0d NAK 64 (flit %0d) %0d cycles after the control flit", ack, last,
                     last_nak - shown_end);
  endtask

  task automatic test_nak_offset64_rx();
    string       note;
    string       notes;
    int unsigned good;
    cfg_replay_timeout    = 4000;
    u_peer.replay_timeout = 6000;
    bring_up();
    apb_write(REG_NAK_TIMEOUT, LONG_NAK_TIMEOUT);

    // At link-up, then with the window across the wrap
    offset64_rx_episode(notes);
    advance_peer_seq(seq_t'(WRAP_START));
    offset64_rx_episode(note);
    notes = {notes, ", ", note};

    good = 0;
    foreach (u_peer.peer_log[i])
      if (u_peer.peer_log[i].hdr.ftype == FLIT_PAYLOAD && !u_peer.peer_log[i].faulted) good++;
    expect_counter(CNT_RX_PAYLOAD, good, good, "RX_PAYLOAD");
    expect_counter(CNT_FEC_UNCORR, 4, 4, "FEC_UNCORR");
    expect_counter(CNT_CRC_FAIL, 0, 0, "CRC_FAIL");
    expect_counter(CNT_DUP, 0, 0, "DUP");
    expect_counter(CNT_PROTO_DROP, 0, 0, "PROTO_DROP");
    finish_test(notes);
  endtask

  // The DUT window is full, and the peer, which lost the first and last flit,
  // NAKs at offsets past 64, then at 64, then the first flit
  task automatic offset64_tx_episode(output string note);
    int unsigned beyond[2] = '{WINDOW + 1, 127};
    seq_t        ack;
    seq_t        first;
    seq_t        last;
    logic [63:0] mark;
    logic [63:0] nak_end;
    hdr_t        hdr;
    int          next_index;
    ack   = u_peer.dut_wire_next - 1'b1;
    first = u_peer.dut_wire_next;
    last  = ack + seq_t'(WINDOW);
    if (u_peer.rx_ack != ack || u_peer.reported_ack != ack)
      fail($sformatf("peer ACK %0d, expected %0d", u_peer.rx_ack, ack));

    // Full DUT window, the first and last flit lost
    u_peer.nak_hold = 1'b1;
    u_peer.discard_rx(first, 1);
    u_peer.discard_rx(last, 1);
    for (int i = 0; i < WINDOW + 4; i++) send_to_dut(SLOTS);
    `WAIT_UNTIL(u_peer.dut_wire_next == seq_t'(last + 1'b1), 4000, "the DUT window to fill")
    wait_cycles(100);
    if (u_peer.dut_wire_next != seq_t'(last + 1'b1))
      fail($sformatf("DUT sent new flit %0d beyond the full window", u_peer.dut_wire_next - 1));
    if (u_peer.rx_ack != ack) fail($sformatf("peer ACK moved to %0d", u_peer.rx_ack));

    // Offsets past the window name no unacknowledged flit
    foreach (beyond[k]) begin
      mark = cycle;
      send_raw_nak(nak_t'(beyond[k]));
      wait_cycles(nak_reaction() + 100);
      nak_end = '0;
      foreach (u_peer.peer_log[i])
        if (u_peer.peer_log[i].start_cycle > mark && u_peer.peer_log[i].hdr.ftype == FLIT_CONTROL &&
            u_peer.peer_log[i].hdr.nak == nak_t'(beyond[k]) && u_peer.peer_log[i].hdr.ack == ack)
          nak_end = u_peer.peer_log[i].end_cycle;
      if (nak_end == 0) fail($sformatf("peer did not send NAK offset %0d", beyond[k]));
      if (dut_flits_after(mark, cycle, FLIT_PAYLOAD, 1'b0) != 0)
        fail($sformatf("DUT sent a payload flit after ACK %0d NAK %0d with the window full", ack,
                       beyond[k]));
    end

    // Offset 64: the last flit goes again, first and alone
    mark = cycle;
    u_peer.send_nak(last);
    `WAIT_UNTIL(dut_sent_count(last) >= 2, 1000, $sformatf("the retransmission of flit %0d", last))
    wait_cycles(200);
    nak_end = '0;
    foreach (u_peer.peer_log[i])
      if (nak_end == 0 && u_peer.peer_log[i].start_cycle > mark &&
          u_peer.peer_log[i].hdr.ftype != FLIT_INIT && u_peer.peer_log[i].hdr.nak != 0) begin
        hdr     = u_peer.peer_log[i].hdr;
        nak_end = u_peer.peer_log[i].end_cycle;
      end
    if (nak_end == 0 || hdr.ack != ack || hdr.nak != nak_t'(WINDOW))
      fail($sformatf("NAK header %s, expected ACK %0d NAK 64", u_peer.describe(hdr), ack));
    next_index = -1;
    foreach (u_peer.dut_log[i])
      if (next_index < 0 && u_peer.dut_log[i].start_cycle > nak_end &&
          u_peer.dut_log[i].hdr.ftype == FLIT_PAYLOAD)
        next_index = i;
    if (next_index < 0 || u_peer.dut_log[next_index].is_new ||
        u_peer.dut_log[next_index].hdr.seq != last)
      fail($sformatf("first DUT payload flit after ACK %0d NAK 64 is not flit %0d again", ack,
                     last));
    if (u_peer.dut_log[next_index].start_cycle - nak_end > nak_reaction())
      fail($sformatf("retransmission of flit %0d started %0d cycles after the NAK", last,
                     u_peer.dut_log[next_index].start_cycle - nak_end));
    if (dut_flits_after(mark, cycle, FLIT_PAYLOAD, 1'b0) != 1)
      fail($sformatf("%0d DUT payload flits after NAK 64, expected 1",
                     dut_flits_after(mark, cycle, FLIT_PAYLOAD, 1'b0)));
    note = $sformatf("ACK %0d NAK 64, flit %0d sent again %0d cycles later", ack, last,
                     u_peer.dut_log[next_index].start_cycle - nak_end);

    // The peer NAKs the first flit, and every flit is delivered in order
    u_peer.nak_hold = 1'b0;
    drain();
    for (int unsigned d = 1; d <= WINDOW; d++) begin
      seq_t seq;
      seq = ack + seq_t'(d);
      if (dut_sent_count(seq) != ((seq == first || seq == last) ? 2 : 1))
        fail($sformatf("flit %0d sent %0d times", seq, dut_sent_count(seq)));
    end
  endtask

  task automatic test_nak_offset64_tx();
    string       note;
    string       notes;
    seq_t        ack;
    logic [63:0] mark;
    cfg_replay_timeout    = 4000;
    cfg_credit_timeout    = 8000;
    u_peer.replay_timeout = 6000;
    bring_up();

    // At link-up, then with the window across the wrap
    offset64_tx_episode(notes);
    advance_dut_seq(seq_t'(WRAP_START));
    offset64_tx_episode(note);
    notes = {notes, ", ", note};

    // Nothing outstanding, so offset 64 names a flit not yet sent
    ack = u_peer.dut_wire_next - 1'b1;
    `WAIT_UNTIL(u_peer.reported_ack == ack, 2000, "the ACK of the last DUT flit")
    mark = cycle;
    send_raw_nak(nak_t'(WINDOW));
    wait_cycles(nak_reaction() + 100);
    if (dut_flits_after(mark, cycle, FLIT_PAYLOAD, 1'b0) != 0)
      fail($sformatf("DUT sent a payload flit after ACK %0d NAK 64 with nothing outstanding",
                     ack));

    expect_counter(CNT_TX_REPLAY, 4, 4, "TX_REPLAY");
    expect_counter(CNT_REPLAY_TIMEOUT, 0, 0, "REPLAY_TIMEOUT");
    expect_counter(CNT_PROTO_DROP, 0, 0, "PROTO_DROP");
    finish_test(notes);
  endtask

  // ===========================================================================
  // Retrain replay order
  // ===========================================================================
  localparam int unsigned DEF_REPLAY_TIMEOUT = 512;
  localparam int unsigned REPLAY_SPAN        = 2 * WINDOW;

  // Electrical-idle passes of the DUT transmitter after link-up, in peer cycles
  logic [63:0] pass_starts[$];
  logic [63:0] pass_ends[$];
  logic        eidle_req_seen;

  always @(negedge clk) begin
    if (rst_n && u_peer.is_up() && phy_eidle_req && !eidle_req_seen)
      pass_starts.push_back(u_peer.cycle);
    if (rst_n && u_peer.is_up() && !phy_eidle_req && eidle_req_seen)
      pass_ends.push_back(u_peer.cycle);
    eidle_req_seen = !rst_n || phy_eidle_req;
  end

  // A retrain ends the flit in flight, waits for the PHY model's acknowledge
  // and wake delays, then replays at most a window of flits
  function automatic int unsigned retrain_limit();
    return (WINDOW + 1) * flit_cycles() + u_peer.EIDLE_ACK_DELAY + u_peer.WAKE_DELAY;
  endfunction

  // ACK of the last good peer header that ended before a cycle
  function automatic seq_t peer_ack_before(logic [63:0] at);
    seq_t ack;
    ack = '1;
    foreach (u_peer.peer_log[i]) begin
      if (u_peer.peer_log[i].end_cycle >= at) break;
      if (u_peer.peer_log[i].start_cycle > u_peer.up_cycle &&
          u_peer.peer_log[i].hdr.ftype != FLIT_INIT && !u_peer.peer_log[i].faulted)
        ack = u_peer.peer_log[i].hdr.ack;
    end
    return ack;
  endfunction

  // Payload flits from the end of one pass to the start of the next. The
  // oldest unacknowledged flit goes first, then every unacknowledged flit in
  // order, then new flits. A flit retired within the ACK bound of section 14
  // may still go, and the oldest may go again once its replay timer has run.
  // Positions count from 128 flits before the first new flit after the pass,
  // so that every sequence number of interest compares without the wrap.
  function automatic string replay_order(logic [63:0] pass_end, logic [63:0] stop,
                                         int unsigned timeout, output string note);
    seq_t        newest;
    seq_t        base;
    seq_t        seq;
    logic [63:0] start;
    logic [63:0] last_start[int];
    int unsigned settle;
    int unsigned position;
    int unsigned next;
    int unsigned high;
    int unsigned low;
    int unsigned first;
    int unsigned oldest;
    int unsigned count;
    int unsigned extra;
    string       kind;
    settle = ACK_SETTLE + flit_cycles();
    newest = '1;
    foreach (u_peer.dut_log[i])
      if (u_peer.dut_log[i].start_cycle < pass_end && u_peer.dut_log[i].is_new &&
          u_peer.dut_log[i].hdr.ftype == FLIT_PAYLOAD)
        newest = u_peer.dut_log[i].hdr.seq;
    base   = newest + 1'b1 - seq_t'(REPLAY_SPAN);
    oldest = seq_dist(peer_ack_before(pass_end) + 1'b1, base);
    count  = 0;
    extra  = 0;
    note   = $sformatf("pass ending at cycle %0d with flits %0d to %0d unacknowledged", pass_end,
                       seq_t'(base + seq_t'(oldest)), newest);
    if (oldest == REPLAY_SPAN)
      note = $sformatf("pass ending at cycle %0d with no flit unacknowledged", pass_end);

    foreach (u_peer.dut_log[i]) begin
      if (u_peer.dut_log[i].hdr.ftype != FLIT_PAYLOAD) continue;
      seq   = u_peer.dut_log[i].hdr.seq;
      start = u_peer.dut_log[i].start_cycle;
      if (start <= pass_end || start >= stop) begin
        last_start[int'(seq)] = start;
        if (start >= stop) break;
        continue;
      end
      position = seq_dist(seq, base);
      high     = seq_dist(peer_ack_before(start) + 1'b1, base);
      low      = seq_dist(peer_ack_before(start - settle) + 1'b1, base);

      // First payload flit after the pass
      if (count == 0) begin
        first = position;
        if (position < low || position > high) begin
          if (u_peer.dut_log[i].is_new) kind = "new";
          else kind = "retransmitted";
          return $sformatf("first payload flit after the %s is %s flit %0d at cycle %0d, %s %0d",
                           note, kind, seq, start, "expected the oldest unacknowledged flit",
                           seq_t'(base + seq_t'(high)));
        end
        next = position + 1;
      end else if (next >= REPLAY_SPAN) begin
        break;

      // Next flit of the replay, or a later one once the flits between are retired
      end else if (position >= next && position < REPLAY_SPAN) begin
        if (position < low)
          return $sformatf("flit %0d retransmitted at cycle %0d after the %s, more than %0d %s",
                           seq, start, note, settle, "cycles after the ACK that retired it");
        if (position > next && position > high)
          return $sformatf("flit %0d at cycle %0d after the %s skips unacknowledged flit %0d",
                           seq, start, note, seq_t'(base + seq_t'(next)));
        next = position + 1;

      // New flit with the replay unfinished
      end else if (position >= REPLAY_SPAN) begin
        if (high < REPLAY_SPAN)
          return $sformatf("new flit %0d at cycle %0d after the %s, before the %s %0d to %0d",
                           seq, start, note, "retransmission of unacknowledged flits",
                           seq_t'(base + seq_t'(high > next ? high : next)), newest);
        next = REPLAY_SPAN;

      // The oldest flit again on its replay timeout
      end else if (timeout != 0 && position >= low && position <= high &&
                   last_start.exists(int'(seq)) &&
                   start - last_start[int'(seq)] + replay_early() >= timeout) begin
        extra++;
      end else begin
        return $sformatf("flit %0d at cycle %0d after the %s comes out of order, %s %0d", seq,
                         start, note, "the replay had reached flit", seq_t'(base + seq_t'(next)));
      end
      last_start[int'(seq)] = start;
      count++;
    end
    if (count == 0 && oldest < REPLAY_SPAN)
      return $sformatf("no payload flit after the %s", note);
    if (count != 0)
      note = $sformatf("%s, replay from flit %0d, %0d payload flits checked, %0d on the %s", note,
                       seq_t'(base + seq_t'(first)), count, extra, "replay timeout");
    return "";
  endfunction

  // Every pass of the run, each up to the start of the next
  task automatic check_passes(int unsigned expected, int unsigned timeout);
    string       error;
    string       note;
    logic [63:0] stop;
    if (pass_ends.size() != expected || pass_starts.size() != expected)
      fail($sformatf("%0d electrical-idle passes after link-up, expected %0d", pass_ends.size(),
                     expected));
    foreach (pass_ends[k]) begin
      stop  = (k + 1 < pass_starts.size()) ? pass_starts[k+1] : '1;
      error = replay_order(pass_ends[k], stop, timeout, note);
      if (error != "") fail(error);
      $display("%s: %s", test_name, note);
    end
  endtask

  // Keeps the DUT transmitter backlogged with messages of whole flits
  task automatic feed_dut();
    feed_stop = 1'b0;
    fork
      while (!feed_stop) begin
        if (src_queue.size() < 48) send_to_dut(SLOTS);
        @(posedge clk);
      end
    join_none
  endtask

  // The DUT retrains on a fifth failed send of one of four lost flits. The
  // peer NAKs the four in consecutive headers, so NAKs of the others reach
  // the DUT while it retrains.
  task automatic test_retrain_order();
    int unsigned offsets[4] = '{0, 12, 31, 47};
    seq_t        lost;
    seq_t        order[$];
    int unsigned messages;
    cfg_replay_timeout = 0;
    bring_up();
    feed_dut();
    `WAIT_UNTIL(u_peer.dut_new_total >= 8, retrain_limit(), "DUT traffic")

    // Episode 0 NAKs the oldest first, episode 1 last
    for (int unsigned episode = 0; episode < 2; episode++) begin
      u_peer.nak_hold = 1'b1;
      lost = u_peer.dut_wire_next + 4;
      order.delete();
      foreach (offsets[k]) begin
        u_peer.discard_rx(lost + seq_t'(offsets[k]), MAX_REPLAYS + 1);
        if (episode == 0) order.push_back(lost + seq_t'(offsets[k]));
        else order.push_front(lost + seq_t'(offsets[k]));
      end
      `WAIT_UNTIL(u_peer.dut_sent.exists(int'(lost + seq_t'(offsets[3]))), retrain_limit(),
                  $sformatf("DUT flit %0d", lost + seq_t'(offsets[3])))
      messages = u_peer.dut_retrain_msgs;

      // Five rounds of NAKs, each once the four retransmissions have gone
      for (int unsigned round = 1; round <= MAX_REPLAYS + 1; round++) begin
        foreach (order[k]) u_peer.send_nak(order[k]);
        if (round > MAX_REPLAYS) break;

        // The newest waits behind up to a window of older flits, section 7.4
        `WAIT_UNTIL(dut_sent_count(order[0]) > round && dut_sent_count(order[1]) > round &&
                    dut_sent_count(order[2]) > round && dut_sent_count(order[3]) > round,
                    (WINDOW + 6) * flit_cycles(), $sformatf("NAK round %0d", round))
      end
      `WAIT_UNTIL(u_peer.dut_retrain_msgs > messages, retrain_limit(), "a DUT RETRAIN message")
      `WAIT_UNTIL(pass_ends.size() > episode, retrain_limit(), "the end of the pass")
      wait_cycles(retrain_limit());
      u_peer.nak_hold = 1'b0;
      `WAIT_UNTIL(seq_dist(u_peer.rx_ack, lost + seq_t'(offsets[3])) < SEQ_MOD / 2, DRAIN_LIMIT,
                  "the lost flits to be delivered")
    end
    feed_stop = 1'b1;
    drain();
    check_passes(2, DEF_REPLAY_TIMEOUT);
    expect_counter(CNT_RETRAIN, 2, 2, "RETRAIN");
    finish_test();
  endtask

  // The peer sends RETRAIN with a few DUT flits unacknowledged and more
  // messages waiting, so the DUT retrains its own transmitter
  task automatic test_peer_retrain_order();
    int unsigned outstanding[3] = '{1, 9, 24};
    seq_t        base;
    int unsigned messages;
    cfg_replay_timeout = 0;
    bring_up();
    foreach (outstanding[k]) begin
      base = u_peer.dut_wire_next;
      messages = u_peer.dut_retrain_msgs;
      u_peer.ack_hold = 1'b1;
      feed_dut();
      `WAIT_UNTIL(u_peer.dut_wire_next == seq_t'(base + seq_t'(outstanding[k])), retrain_limit(),
                  $sformatf("%0d DUT flits", outstanding[k]))
      u_peer.send_pmsg(PMSG_RETRAIN);
      `WAIT_UNTIL(pass_ends.size() > k, retrain_limit(), "a pass after the peer RETRAIN")

      // ACKs held until the replay of the window is over
      wait_cycles(retrain_limit());
      u_peer.ack_hold = 1'b0;
      feed_stop = 1'b1;
      drain();
      if (u_peer.dut_retrain_msgs != messages) fail("DUT sent RETRAIN on the peer RETRAIN");
    end
    check_passes(3, DEF_REPLAY_TIMEOUT);
    expect_counter(CNT_RETRAIN, 3, 3, "RETRAIN");
    finish_test();
  endtask

  // One flit lost twelve times. Its failed sends retrain the DUT with the
  // window full, and with the replay timeout then cut to 24 cycles its
  // timeouts retrain the DUT again halfway through the retrain replay.
  task automatic test_nested_retrain_order();
    localparam int unsigned FIRST_TIMEOUT = 96;
    localparam int unsigned TIMEOUT       = 24;
    localparam int unsigned LOSSES        = 12;
    seq_t lost;
    cfg_replay_timeout = FIRST_TIMEOUT;
    bring_up();
    feed_dut();
    `WAIT_UNTIL(u_peer.dut_new_total >= 8, retrain_limit(), "DUT traffic")
    lost = u_peer.dut_wire_next + 8;
    u_peer.discard_rx(lost, LOSSES);

    // Five failed sends, the replays on the replay timeout or a peer NAK
    `WAIT_UNTIL(u_peer.dut_retrain_msgs > 0, (MAX_REPLAYS + 1) * FIRST_TIMEOUT + retrain_limit(),
                "the first DUT RETRAIN message")
    u_peer.nak_hold = 1'b1;
    apb_write(REG_REPLAY_TIMEOUT, TIMEOUT);
    if (pass_ends.size() != 0) fail("the first pass ended before the replay timeout was written");
    `WAIT_UNTIL(u_peer.dut_retrain_msgs > 1, 2 * retrain_limit(), "the second DUT RETRAIN message")
    `WAIT_UNTIL(pass_ends.size() > 1, retrain_limit(), "the end of the second pass")
    wait_cycles(retrain_limit());
    u_peer.nak_hold = 1'b0;
    feed_stop = 1'b1;
    drain();
    if (dut_sent_count(lost) <= LOSSES)
      fail($sformatf("flit %0d sent %0d times with %0d losses", lost, dut_sent_count(lost),
                     LOSSES));
    check_passes(2, TIMEOUT);
    expect_counter(CNT_RETRAIN, 2, 2, "RETRAIN");
    finish_test();
  endtask

  // ===========================================================================
  // NAK timeout
  // ===========================================================================

  // Every DUT NAK of a flit comes at least the NAK timeout after the header
  // that carried its last NAK. A flit that the ACK has passed starts afresh.
  function automatic string nak_spacing(logic [63:0] from_cycle, int unsigned timeout,
                                        inout int unsigned repeats, inout int unsigned closest);
    logic [63:0] last_nak[SEQ_MOD];
    bit          naked[SEQ_MOD];
    bit          started;
    seq_t        ack;
    seq_t        missing;
    hdr_t        hdr;
    logic [63:0] start;
    int unsigned gap;
    started = 1'b0;
    foreach (naked[s]) naked[s] = 1'b0;
    foreach (u_peer.dut_log[i]) begin
      hdr   = u_peer.dut_log[i].hdr;
      start = u_peer.dut_log[i].start_cycle;
      if (start <= from_cycle || hdr.ftype == FLIT_INIT) continue;
      if (started && seq_dist(hdr.ack, ack) <= WINDOW)
        for (int unsigned d = 1; d <= seq_dist(hdr.ack, ack); d++)
          naked[int'(ack + seq_t'(d))] = 1'b0;
      started = 1'b1;
      ack     = hdr.ack;
      if (hdr.nak == 0) continue;
      missing = hdr.ack + seq_t'(hdr.nak);
      if (naked[int'(missing)]) begin
        gap = start - last_nak[int'(missing)];
        repeats++;
        if (gap < closest) closest = gap;
        if (gap + timer_early() < timeout)
          return $sformatf("flit %0d NAKed at cycle %0d, %0d cycles after its last NAK at %0d, %s",
                           missing, start, gap, last_nak[int'(missing)],
                           $sformatf("with NAK timeout %0d", timeout));
      end
      naked[int'(missing)]    = 1'b1;
      last_nak[int'(missing)] = start;
    end
    return "";
  endfunction

  // Peer flits lost, with the number of sends lost for each offset
  task automatic nak_episode(int unsigned timeout, int unsigned offsets[$], int unsigned losses[$],
                             inout int unsigned repeats, inout int unsigned closest);
    seq_t        first;
    logic [63:0] mark;
    string       error;
    apb_write(REG_NAK_TIMEOUT, timeout);
    first = u_peer.tx_next + 4;
    foreach (offsets[k])
      for (int unsigned n = 0; n < losses[k]; n++) u_peer.drop_payload(first + seq_t'(offsets[k]));
    mark = u_peer.cycle;
    for (int i = 0; i < 80; i++) send_to_peer(SLOTS);
    drain();
    if (u_peer.tx_faults.size() != 0) fail("a planned loss was never applied");
    error = nak_spacing(mark, timeout, repeats, closest);
    if (error != "") fail(error);
  endtask

  // One-way traffic into the DUT. A lost flit and its first retransmission,
  // with newer flits lost as its NAK timer expires, over a sweep of the NAK
  // timeout, then bursts of losses a flit or two apart.
  task automatic test_nak_timeout_sweep();
    localparam int unsigned SWEEP_FIRST = 176;
    localparam int unsigned SWEEP_LAST  = 200;
    int unsigned repeats;
    int unsigned closest;
    int unsigned sweep_repeats;
    u_peer.replay_timeout = 6000;
    bring_up();
    repeats = 0;
    closest = '1;
    for (int unsigned timeout = SWEEP_FIRST; timeout <= SWEEP_LAST; timeout++)
      nak_episode(timeout, '{0, 44, 45, 46}, '{2, 1, 1, 1}, repeats, closest);
    sweep_repeats = repeats;
    if (sweep_repeats < SWEEP_LAST - SWEEP_FIRST + 1)
      fail($sformatf("%0d repeated NAKs in %0d episodes, each lost its first flit twice",
                     sweep_repeats, SWEEP_LAST - SWEEP_FIRST + 1));
    for (int unsigned timeout = 32; timeout <= 96; timeout += 16) begin
      nak_episode(timeout, '{0, 2, 4, 6, 8}, '{2, 2, 2, 1, 1}, repeats, closest);
      nak_episode(timeout, '{0, 1, 2, 5, 6}, '{2, 2, 1, 2, 1}, repeats, closest);
    end
    finish_test($sformatf("%0d repeated NAKs, %0d in the sweep, the closest %0d cycles apart",
                          repeats, sweep_repeats, closest));
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  bit setup_done;
  bit claimed;

  initial begin
    cycle              = '0;
    tb_errors          = 0;
    setup_done         = 1'b0;
    claimed            = 1'b0;

    // A falling edge before the first clock, so the asynchronous reset acts
    // whatever the initial state
    rst_n              = 1'b1;
    #(CLK_PERIOD / 4);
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
    cfg_width_timeout  = '0;
    eidle_req_seen     = 1'b1;
    s_axis_tvalid      = 1'b0;
    m_axis_tready      = 1'b0;

    if (!$value$plusargs("test=%s", test_kind)) test_kind = "link_up";
    if (!$value$plusargs("name=%s", test_name)) test_name = test_kind;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 100000;
    if (!$value$plusargs("lanes=%d", link_lanes)) link_lanes = 8;
    if ($test$plusargs("verbose")) u_peer.verbose = 1'b1;
    rand_state = 32'h9e37_79b9 ^ seed;
    void'(rand32());
    @(posedge clk);
    u_peer.seed(seed * 7 + 3);

    setup_done = 1'b1;
    @(posedge clk);
    if (!claimed) fail($sformatf("unknown test %s", test_kind));
  end

  // Tests are split over several processes, because each process becomes one
  // C++ function whose compile time grows steeply with its size
  initial begin
    wait (setup_done);
    case (test_kind)
      "link_up":        begin claimed = 1'b1; test_link_up(); end
      "msg_each_way":   begin claimed = 1'b1; test_msg_each_way(); end
      "nak_retransmit": begin claimed = 1'b1; test_nak_retransmit(); end
      "replay_timeout": begin claimed = 1'b1; test_replay_timeout(); end
      "retrain":        begin claimed = 1'b1; test_retrain(); end
      "duplicate":      begin claimed = 1'b1; test_duplicate(); end
      "out_of_window":  begin claimed = 1'b1; test_out_of_window(); end
      "seq_wrap":       begin claimed = 1'b1; test_seq_wrap(); end
      "tail_loss":      begin claimed = 1'b1; test_tail_loss(); end
      "miscorrect":     begin claimed = 1'b1; test_miscorrect(); end
      "credit_hold":    begin claimed = 1'b1; test_credit_hold(); end
      "credit_req":     begin claimed = 1'b1; test_credit_req(); end
      "peer_reset":     begin claimed = 1'b1; test_peer_reset(); end
      default:          ;
    endcase
  end

  initial begin
    wait (setup_done);
    case (test_kind)
      "full_buffer_ack":    begin claimed = 1'b1; test_full_buffer_ack(); end
      "ack_cancels_replay": begin claimed = 1'b1; test_ack_cancels_replay(); end
      "nak_wrap":           begin claimed = 1'b1; test_nak_wrap(); end
      "ctrl_seq":           begin claimed = 1'b1; test_ctrl_seq(); end
      "old_session_init":   begin claimed = 1'b1; test_old_session_init(); end
      "dut_reset":          begin claimed = 1'b1; test_dut_reset(); end
      "width_stale_ack":    begin claimed = 1'b1; test_width_stale_ack(); end
      "width_repeat":       begin claimed = 1'b1; test_width_repeat(); end
      default:              ;
    endcase
  end

  initial begin
    wait (setup_done);
    case (test_kind)
      "ack_nak_header":   begin claimed = 1'b1; test_ack_nak_header(); end
      "nak_ack_carrier":  begin claimed = 1'b1; test_nak_ack_carrier(); end
      "replay_corrected": begin claimed = 1'b1; test_replay_corrected(); end
      "replay_discarded": begin claimed = 1'b1; test_replay_discarded(); end
      default:            ;
    endcase
  end

  initial begin
    wait (setup_done);
    case (test_kind)
      "nak_offset64_rx": begin claimed = 1'b1; test_nak_offset64_rx(); end
      "nak_offset64_tx": begin claimed = 1'b1; test_nak_offset64_tx(); end
      default:           ;
    endcase
  end

  initial begin
    wait (setup_done);
    case (test_kind)
      "retrain_order":        begin claimed = 1'b1; test_retrain_order(); end
      "peer_retrain_order":   begin claimed = 1'b1; test_peer_retrain_order(); end
      "nested_retrain_order": begin claimed = 1'b1; test_nested_retrain_order(); end
      "nak_timeout_sweep":    begin claimed = 1'b1; test_nak_timeout_sweep(); end
      default:                ;
    endcase
  end

endmodule

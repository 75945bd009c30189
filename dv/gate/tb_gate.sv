// =============================================================================
// tb_gate.sv : Two synthesized link ends back to back in Icarus
// =============================================================================

`timescale 1ns / 1ps

module tb_gate;

  import pyl_pkg::*;
  import pyl_gate_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam logic [11:0] REG_ID         = 12'h000;
  localparam logic [11:0] REG_CTRL       = 12'h004;
  localparam logic [11:0] REG_STATUS     = 12'h008;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] REG_QUIET      = 12'h034;
  localparam logic [11:0] REG_COUNTERS   = 12'h100;
  localparam logic [31:0] ID_VALUE       = 32'h504C4C01;

  localparam int unsigned CNT_FEC_UNCORR     = 3;
  localparam int unsigned CNT_CRC_FAIL       = 4;
  localparam int unsigned CNT_FRAME_ERR      = 5;
  localparam int unsigned CNT_PROTO_DROP     = 7;
  localparam int unsigned CNT_ACK_BAD        = 8;
  localparam int unsigned CNT_MALFORMED      = 9;
  localparam int unsigned CNT_FIRST_MISMATCH = 10;
  localparam int unsigned CNT_TX_PAYLOAD     = 11;
  localparam int unsigned CNT_TX_REPLAY      = 14;
  localparam int unsigned CNT_WIDTH_CHANGE   = 21;

  localparam logic [31:0] IRQ_LINK_UP      = 32'h01;
  localparam logic [31:0] IRQ_WIDTH_CHANGE = 32'h20;

  localparam int unsigned RESET_CYCLES   = 16;
  localparam int unsigned SETTLE_CYCLES  = 2;
  localparam int unsigned MAX_REPORTED   = 40;
  localparam int unsigned GRACE_CYCLES   = 50;

  // Quiet time, written right after release, still above the bench's round
  // trip of about 130 cycles at x2
  localparam logic [31:0] QUIET_CYCLES = 32'd256;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================
  // Initialized in the declarations, so that time 0 sees no clock edge
  logic            clk     = 1'b0;
  logic            rst_n_a = 1'b0;
  logic            rst_n_b = 1'b0;
  longint unsigned cycle   = 0;
  logic [63:0]     cycle_vec;

  always #1.5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  assign cycle_vec = cycle;

  // ===========================================================================
  // Nets of both ends
  // ===========================================================================
  logic [AXIS_DATA_W-1:0]    s_tdata_a,    s_tdata_b;
  logic [AXIS_KEEP_W-1:0]    s_tkeep_a,    s_tkeep_b;
  logic [AXIS_TX_USER_W-1:0] s_tuser_a,    s_tuser_b;
  logic                      s_tlast_a,    s_tlast_b;
  logic                      s_tvalid_a,   s_tvalid_b;
  logic                      s_tready_a,   s_tready_b;
  logic [AXIS_DATA_W-1:0]    m_tdata_a,    m_tdata_b;
  logic [AXIS_KEEP_W-1:0]    m_tkeep_a,    m_tkeep_b;
  logic [AXIS_RX_USER_W-1:0] m_tuser_a,    m_tuser_b;
  logic                      m_tlast_a,    m_tlast_b;
  logic                      m_tvalid_a,   m_tvalid_b;
  logic                      m_tready_a,   m_tready_b;
  logic [APB_ADDR_W-1:0]     paddr_a,      paddr_b;
  logic                      psel_a,       psel_b;
  logic                      penable_a,    penable_b;
  logic                      pwrite_a,     pwrite_b;
  logic [APB_DATA_W-1:0]     pwdata_a,     pwdata_b;
  logic [APB_STRB_W-1:0]     pstrb_a,      pstrb_b;
  logic [2:0]                pprot_a,      pprot_b;
  logic [APB_DATA_W-1:0]     prdata_a,     prdata_b;
  logic                      pready_a,     pready_b;
  logic                      pslverr_a,    pslverr_b;
  logic                      irq_a,        irq_b;
  logic                      link_up_a,    link_up_b;
  logic [LANES*LANE_W-1:0]   tx_data_a,    tx_data_b;
  logic [LANES-1:0]          tx_valid_a,   tx_valid_b;
  logic [LANES*LANE_W-1:0]   rx_data_a,    rx_data_b;
  logic [LANES-1:0]          rx_valid_a,   rx_valid_b;
  logic [LANES-1:0]          lane_en_a,    lane_en_b;
  logic [LANES-1:0]          lane_ready_a, lane_ready_b;
  logic                      eidle_req_a,  eidle_req_b;
  logic                      eidle_ack_a,  eidle_ack_b;

  // ===========================================================================
  // Link ends
  // ===========================================================================
  pyl_link u_a (
    .clk_i            (clk),
    .rst_ni           (rst_n_a),
    .s_axis_tdata_i   (s_tdata_a),
    .s_axis_tkeep_i   (s_tkeep_a),
    .s_axis_tuser_i   (s_tuser_a),
    .s_axis_tlast_i   (s_tlast_a),
    .s_axis_tvalid_i  (s_tvalid_a),
    .s_axis_tready_o  (s_tready_a),
    .m_axis_tdata_o   (m_tdata_a),
    .m_axis_tkeep_o   (m_tkeep_a),
    .m_axis_tuser_o   (m_tuser_a),
    .m_axis_tlast_o   (m_tlast_a),
    .m_axis_tvalid_o  (m_tvalid_a),
    .m_axis_tready_i  (m_tready_a),
    .paddr_i          (paddr_a),
    .psel_i           (psel_a),
    .penable_i        (penable_a),
    .pwrite_i         (pwrite_a),
    .pwdata_i         (pwdata_a),
    .pstrb_i          (pstrb_a),
    .pprot_i          (pprot_a),
    .prdata_o         (prdata_a),
    .pready_o         (pready_a),
    .pslverr_o        (pslverr_a),
    .irq_o            (irq_a),
    .link_up_o        (link_up_a),
    .phy_tx_data_o    (tx_data_a),
    .phy_tx_valid_o   (tx_valid_a),
    .phy_rx_data_i    (rx_data_a),
    .phy_rx_valid_i   (rx_valid_a),
    .phy_lane_en_o    (lane_en_a),
    .phy_lane_ready_i (lane_ready_a),
    .phy_eidle_req_o  (eidle_req_a),
    .phy_eidle_ack_i  (eidle_ack_a)
  );

  pyl_link u_b (
    .clk_i            (clk),
    .rst_ni           (rst_n_b),
    .s_axis_tdata_i   (s_tdata_b),
    .s_axis_tkeep_i   (s_tkeep_b),
    .s_axis_tuser_i   (s_tuser_b),
    .s_axis_tlast_i   (s_tlast_b),
    .s_axis_tvalid_i  (s_tvalid_b),
    .s_axis_tready_o  (s_tready_b),
    .m_axis_tdata_o   (m_tdata_b),
    .m_axis_tkeep_o   (m_tkeep_b),
    .m_axis_tuser_o   (m_tuser_b),
    .m_axis_tlast_o   (m_tlast_b),
    .m_axis_tvalid_o  (m_tvalid_b),
    .m_axis_tready_i  (m_tready_b),
    .paddr_i          (paddr_b),
    .psel_i           (psel_b),
    .penable_i        (penable_b),
    .pwrite_i         (pwrite_b),
    .pwdata_i         (pwdata_b),
    .pstrb_i          (pstrb_b),
    .pprot_i          (pprot_b),
    .prdata_o         (prdata_b),
    .pready_o         (pready_b),
    .pslverr_o        (pslverr_b),
    .irq_o            (irq_b),
    .link_up_o        (link_up_b),
    .phy_tx_data_o    (tx_data_b),
    .phy_tx_valid_o   (tx_valid_b),
    .phy_rx_data_i    (rx_data_b),
    .phy_rx_valid_i   (rx_valid_b),
    .phy_lane_en_o    (lane_en_b),
    .phy_lane_ready_i (lane_ready_b),
    .phy_eidle_req_o  (eidle_req_b),
    .phy_eidle_ack_i  (eidle_ack_b)
  );

  // ===========================================================================
  // Bus-functional models
  // ===========================================================================
  pyl_gate_axis_src #(
    .DIR(DIR_AB)
  ) u_src_a (
    .clk_i    (clk),
    .rst_ni   (rst_n_a),
    .tdata_o  (s_tdata_a),
    .tkeep_o  (s_tkeep_a),
    .tuser_o  (s_tuser_a),
    .tlast_o  (s_tlast_a),
    .tvalid_o (s_tvalid_a),
    .tready_i (s_tready_a)
  );

  pyl_gate_axis_src #(
    .DIR(DIR_BA)
  ) u_src_b (
    .clk_i    (clk),
    .rst_ni   (rst_n_b),
    .tdata_o  (s_tdata_b),
    .tkeep_o  (s_tkeep_b),
    .tuser_o  (s_tuser_b),
    .tlast_o  (s_tlast_b),
    .tvalid_o (s_tvalid_b),
    .tready_i (s_tready_b)
  );

  pyl_gate_axis_sink #(
    .DIR(DIR_BA)
  ) u_sink_a (
    .clk_i    (clk),
    .rst_ni   (rst_n_a),
    .tdata_i  (m_tdata_a),
    .tkeep_i  (m_tkeep_a),
    .tuser_i  (m_tuser_a),
    .tlast_i  (m_tlast_a),
    .tvalid_i (m_tvalid_a),
    .tready_o (m_tready_a)
  );

  pyl_gate_axis_sink #(
    .DIR(DIR_AB)
  ) u_sink_b (
    .clk_i    (clk),
    .rst_ni   (rst_n_b),
    .tdata_i  (m_tdata_b),
    .tkeep_i  (m_tkeep_b),
    .tuser_i  (m_tuser_b),
    .tlast_i  (m_tlast_b),
    .tvalid_i (m_tvalid_b),
    .tready_o (m_tready_b)
  );

  pyl_gate_apb #(
    .NAME("apb A")
  ) u_apb_a (
    .clk_i     (clk),
    .paddr_o   (paddr_a),
    .psel_o    (psel_a),
    .penable_o (penable_a),
    .pwrite_o  (pwrite_a),
    .pwdata_o  (pwdata_a),
    .pstrb_o   (pstrb_a),
    .pprot_o   (pprot_a),
    .prdata_i  (prdata_a),
    .pready_i  (pready_a),
    .pslverr_i (pslverr_a)
  );

  pyl_gate_apb #(
    .NAME("apb B")
  ) u_apb_b (
    .clk_i     (clk),
    .paddr_o   (paddr_b),
    .psel_o    (psel_b),
    .penable_o (penable_b),
    .pwrite_o  (pwrite_b),
    .pwdata_o  (pwdata_b),
    .pstrb_o   (pstrb_b),
    .pprot_o   (pprot_b),
    .prdata_i  (prdata_b),
    .pready_i  (pready_b),
    .pslverr_i (pslverr_b)
  );

  pyl_gate_phy #(
    .NAME ("PHY A to B"),
    .DELAY(33)
  ) u_phy_ab (
    .clk_i           (clk),
    .tx_data_i       (tx_data_a),
    .tx_valid_i      (tx_valid_a),
    .lane_en_i       (lane_en_a),
    .lane_ready_o    (lane_ready_a),
    .eidle_req_i     (eidle_req_a),
    .eidle_ack_o     (eidle_ack_a),
    .rx_data_o       (rx_data_b),
    .rx_valid_o      (rx_valid_b),
    .rx_lane_ready_i (lane_ready_b)
  );

  pyl_gate_phy #(
    .NAME ("PHY B to A"),
    .DELAY(34)
  ) u_phy_ba (
    .clk_i           (clk),
    .tx_data_i       (tx_data_b),
    .tx_valid_i      (tx_valid_b),
    .lane_en_i       (lane_en_b),
    .lane_ready_o    (lane_ready_b),
    .eidle_req_i     (eidle_req_b),
    .eidle_ack_o     (eidle_ack_b),
    .rx_data_o       (rx_data_a),
    .rx_valid_o      (rx_valid_a),
    .rx_lane_ready_i (lane_ready_a)
  );

  pyl_tb_watchdog u_watchdog (
    .clk_i   (clk),
    .cycle_i (cycle_vec)
  );

  // Progress of a long run, flushed so that the log can be followed
  always @(posedge clk) begin
    if (cycle % 1000 == 0 && cycle != 0) begin
      $display("NOTE cycle %0d: %0d A to B and %0d B to A messages delivered", cycle,
               u_sink_b.received, u_sink_a.received);
      $fflush;
    end
  end

  // ===========================================================================
  // Unknown control outputs
  // ===========================================================================
  bit              xcheck;
  int unsigned     xerrors;
  longint unsigned release_cycle;
  longint unsigned last_unknown[2];
  longint unsigned first_unknown;
  bit              seen_unknown[2];
  string           reported[2];
  int unsigned     reports;

  initial begin
    xcheck          = 1'b0;
    xerrors         = 0;
    release_cycle   = 0;
    last_unknown[0] = 0;
    last_unknown[1] = 0;
    first_unknown   = 0;
    seen_unknown[0] = 1'b0;
    seen_unknown[1] = 1'b0;
    reported[0]     = "";
    reported[1]     = "";
    reports         = 0;
  end

  function automatic string unknown_controls(
      input logic tready, input logic m_tvalid, input logic [AXIS_KEEP_W-1:0] m_tkeep,
      input logic [AXIS_RX_USER_W-1:0] m_tuser, input logic m_tlast, input logic pready,
      input logic pslverr, input logic irq, input logic link_up, input logic [LANES-1:0] lane_en,
      input logic eidle_req, input logic [LANES-1:0] tx_valid);
    string names;
    names = "";
    if (unknown(tready)) names = {names, " s_axis_tready_o"};
    if (unknown(m_tvalid)) names = {names, " m_axis_tvalid_o"};
    if (m_tvalid === 1'b1 &&
        (unknown(m_tkeep) || unknown(m_tuser) || unknown(m_tlast))) begin
      names = {names, $sformatf(" m_axis_tkeep_o=%h m_axis_tuser_o=%b m_axis_tlast_o=%b with valid",
                                m_tkeep, m_tuser, m_tlast)};
    end
    if (unknown(pready)) names = {names, " pready_o"};
    if (unknown(pslverr)) names = {names, " pslverr_o"};
    if (unknown(irq)) names = {names, " irq_o"};
    if (unknown(link_up)) names = {names, " link_up_o"};
    if (unknown(lane_en)) names = {names, $sformatf(" phy_lane_en_o=%b", lane_en)};
    if (unknown(eidle_req)) names = {names, " phy_eidle_req_o"};
    if (unknown(tx_valid)) names = {names, $sformatf(" phy_tx_valid_o=%b", tx_valid)};
    return names;
  endfunction

  // Every change of the set of unknown outputs is reported
  task automatic check_known(input int unsigned e, input string names);
    if (names != "") begin
      last_unknown[e] = cycle;
      seen_unknown[e] = 1'b1;
    end
    if (!xcheck) return;
    if (names != "") begin
      if (xerrors == 0) first_unknown = cycle;
      xerrors++;
    end
    if (names != reported[e] && reports < MAX_REPORTED) begin
      reports++;
      if (names == "") $display("NOTE cycle %0d: end %s known again", cycle, e == 0 ? "A" : "B");
      else $display("ERROR cycle %0d: end %s unknown:%s", cycle, e == 0 ? "A" : "B", names);
    end
    reported[e] = names;
  endtask

  task automatic report_unknown();
    for (int e = 0; e < 2; e++) begin
      if (seen_unknown[e]) begin
        $display("NOTE end %s: outputs last unknown in cycle %0d, reset released in cycle %0d",
                 e == 0 ? "A" : "B", last_unknown[e], release_cycle);
      end else begin
        $display("NOTE end %s: outputs known in every cycle", e == 0 ? "A" : "B");
      end
    end
  endtask

  // Sampled mid-cycle, once the zero-delay netlist has settled
  always @(negedge clk) begin
    check_known(0, unknown_controls(s_tready_a, m_tvalid_a, m_tkeep_a, m_tuser_a, m_tlast_a,
                                    pready_a, pslverr_a, irq_a, link_up_a, lane_en_a,
                                    eidle_req_a, tx_valid_a));
    check_known(1, unknown_controls(s_tready_b, m_tvalid_b, m_tkeep_b, m_tuser_b, m_tlast_b,
                                    pready_b, pslverr_b, irq_b, link_up_b, lane_en_b,
                                    eidle_req_b, tx_valid_b));
  end

  // ===========================================================================
  // Test state and register access
  // ===========================================================================
  string       failure;
  logic [31:0] seed;
  int unsigned messages;

  task automatic fail(input string reason);
    if (failure == "") failure = reason;
    $display("ERROR %0t cycle %0d: %s", $time, cycle, reason);
  endtask

  task automatic apb_write(input int unsigned e, input logic [11:0] addr, input logic [31:0] data);
    if (e == 0) u_apb_a.write(addr, data);
    else u_apb_b.write(addr, data);
  endtask

  task automatic apb_read(input int unsigned e, input logic [11:0] addr, output logic [31:0] data);
    if (e == 0) u_apb_a.read(addr, data);
    else u_apb_b.read(addr, data);
  endtask

  function automatic logic [1:0] width_code(input int unsigned lanes);
    case (lanes)
      8:       return 2'd2;
      4:       return 2'd1;
      default: return 2'd0;
    endcase
  endfunction

  // Target width, standby off
  task automatic set_width(input int unsigned e, input int unsigned lanes);
    apb_write(e, REG_CTRL, {30'h0, width_code(lanes)});
  endtask

  // Both ends up, both directions at the width, no negotiation in progress
  task automatic wait_width(input int unsigned lanes, input int unsigned limit);
    logic [31:0]     status_a;
    logic [31:0]     status_b;
    logic [1:0]      code;
    longint unsigned start;
    code  = width_code(lanes);
    start = cycle;
    do begin
      apb_read(0, REG_STATUS, status_a);
      apb_read(1, REG_STATUS, status_b);
      if (cycle - start > limit) begin
        fail($sformatf("x%0d not reached after %0d cycles (STATUS A %08h B %08h)", lanes, limit,
                       status_a, status_b));
        return;
      end
    end while (status_a[2:0] !== 3'd2 || status_b[2:0] !== 3'd2 ||
               status_a[5:4] !== code || status_b[5:4] !== code ||
               status_a[7:6] !== code || status_b[7:6] !== code ||
               status_a[26] !== 1'b0 || status_b[26] !== 1'b0);
    $display("NOTE cycle %0d: x%0d on both ends after %0d cycles", cycle, lanes, cycle - start);
    $fflush;
  endtask

  task automatic wait_accepted(input int unsigned count, input int unsigned limit);
    longint unsigned start;
    start = cycle;
    while (u_src_a.accepted < count || u_src_b.accepted < count) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("sources stalled at %0d and %0d messages", u_src_a.accepted,
                       u_src_b.accepted));
        return;
      end
    end
  endtask

  task automatic wait_received(input int unsigned limit);
    longint unsigned start;
    start = cycle;
    while (u_sink_a.received < messages || u_sink_b.received < messages) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("%0d A to B and %0d B to A of %0d messages after %0d cycles",
                       u_sink_b.received, u_sink_a.received, messages, limit));
        return;
      end
    end
  endtask

  task automatic check_counters(input int unsigned e);
    logic [31:0] value;
    int unsigned clean[7];
    clean = '{CNT_FEC_UNCORR, CNT_CRC_FAIL, CNT_FRAME_ERR, CNT_PROTO_DROP, CNT_ACK_BAD,
              CNT_MALFORMED, CNT_FIRST_MISMATCH};
    foreach (clean[i]) begin
      apb_read(e, REG_COUNTERS + 12'(4 * clean[i]), value);
      if (value !== 0) fail($sformatf("end %0d: counter %0d is %0d on a clean link", e, clean[i],
                                      value));
    end
    apb_read(e, REG_COUNTERS + 12'(4 * CNT_WIDTH_CHANGE), value);
    if (value !== 3) fail($sformatf("end %0d: WIDTH_CHANGE %0d, expected 3", e, value));
    apb_read(e, REG_COUNTERS + 12'(4 * CNT_TX_PAYLOAD), value);
    $display("NOTE end %s: %0d payload flits sent", e == 0 ? "A" : "B", value);
    apb_read(e, REG_COUNTERS + 12'(4 * CNT_TX_REPLAY), value);
    $display("NOTE end %s: %0d payload flits retransmitted", e == 0 ? "A" : "B", value);
  endtask

  // Level interrupt from LINK_UP and WIDTH_CHANGE, cleared by writing 1
  task automatic check_irq(input int unsigned e);
    logic [31:0] value;
    logic        irq;
    apb_read(e, REG_IRQ_STATUS, value);
    irq = (e == 0) ? irq_a : irq_b;
    if ((value & (IRQ_LINK_UP | IRQ_WIDTH_CHANGE)) !== (IRQ_LINK_UP | IRQ_WIDTH_CHANGE)) begin
      fail($sformatf("end %0d: IRQ_STATUS %08h without LINK_UP and WIDTH_CHANGE", e, value));
    end
    if (irq !== 1'b1) fail($sformatf("end %0d: irq_o %b with IRQ_STATUS %08h", e, irq, value));
    apb_write(e, REG_IRQ_STATUS, value);
    apb_read(e, REG_IRQ_STATUS, value);
    irq = (e == 0) ? irq_a : irq_b;
    if (value !== 0 || irq !== 1'b0) begin
      fail($sformatf("end %0d: IRQ_STATUS %08h irq_o %b after clearing", e, value, irq));
    end
  endtask

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  initial begin
    logic [31:0]     id_a;
    logic [31:0]     id_b;
    int unsigned     errors;
    longint unsigned start;

    $timeformat(-9, 1, " ns", 10);
    failure = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("msgs=%d", messages)) messages = 300;
    u_watchdog.set_limit(3000 + 10 * messages);
    u_src_a.set_seed(seed);
    u_src_b.set_seed(seed);
    u_sink_a.set_seed(seed);
    u_sink_b.set_seed(seed);

    // Reset, released with a read of ID in the first cycle after it
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n_a <= 1'b1;
    rst_n_b <= 1'b1;
    release_cycle = cycle;
    fork
      u_apb_a.read(REG_ID, id_a);
      u_apb_b.read(REG_ID, id_b);
    join
    $display("NOTE cycle %0d: reset released, outputs known since cycle %0d (A) and %0d (B)",
             release_cycle, seen_unknown[0] ? last_unknown[0] + 1 : 0,
             seen_unknown[1] ? last_unknown[1] + 1 : 0);
    if (id_a !== ID_VALUE) fail($sformatf("end A: ID %08h in the first cycle after reset", id_a));
    if (id_b !== ID_VALUE) fail($sformatf("end B: ID %08h in the first cycle after reset", id_b));

    // Bring-up at x8
    for (int e = 0; e < 2; e++) begin
      apb_write(e, REG_QUIET, QUIET_CYCLES);
      apb_write(e, REG_IRQ_ENABLE, IRQ_LINK_UP | IRQ_WIDTH_CHANGE);
      set_width(e, 8);
    end
    wait_width(8, 20000);

    // Traffic both ways, x8 to x2 and back under it
    start = cycle;
    u_src_a.start(messages);
    u_src_b.start(messages);
    wait_accepted(messages / 3, 20000);
    set_width(0, 2);
    wait_width(2, 20000);
    wait_accepted(2 * messages / 3, 40000);
    set_width(0, 8);
    wait_width(8, 20000);
    wait_received(20000 + 20 * messages);
    $display("NOTE cycle %0d: %0d messages each way (%0d and %0d slots) in %0d cycles", cycle,
             messages, u_sink_b.slots, u_sink_a.slots, cycle - start);

    // Nothing more arrives
    repeat (200) @(posedge clk);
    if (u_sink_a.received != messages || u_sink_b.received != messages) begin
      fail($sformatf("%0d A to B and %0d B to A messages delivered, expected %0d",
                     u_sink_b.received, u_sink_a.received, messages));
    end
    for (int e = 0; e < 2; e++) begin
      check_counters(e);
      check_irq(e);
    end

    // Verdict
    report_unknown();
    $display("NOTE cycle %0d: end of test", cycle);
    errors = u_sink_a.errors + u_sink_b.errors + u_apb_a.errors + u_apb_b.errors +
             u_phy_ab.errors + u_phy_ba.errors + u_phy_ab.unknown_flits + u_phy_ba.unknown_flits;
    if (failure == "" && xerrors != 0) begin
      failure = $sformatf("%0d cycles with unknown control outputs", xerrors);
    end
    if (failure == "" && errors != 0) failure = $sformatf("%0d bench errors", errors);
    if (failure == "") $display("PASS gate_width_change");
    else $display("FAIL gate_width_change: %s", failure);
    $finish;
  end

  // Known control outputs from the settle window after release
  initial begin
    wait (rst_n_a === 1'b1 && rst_n_b === 1'b1);
    repeat (SETTLE_CYCLES) @(posedge clk);
    xcheck = 1'b1;
  end

  // The first error ends the run shortly after, because the netlist runs at a
  // few cycles a second and the watchdog would take tens of minutes
  initial begin
    longint unsigned first_error;
    wait (xerrors != 0 || u_sink_a.errors != 0 || u_sink_b.errors != 0 || u_apb_a.errors != 0 ||
          u_apb_b.errors != 0 || u_phy_ab.errors != 0 || u_phy_ba.errors != 0);
    first_error = cycle;
    repeat (GRACE_CYCLES) @(posedge clk);
    report_unknown();
    if (xerrors != 0) begin
      $display("FAIL gate_width_change: unknown control outputs from cycle %0d", first_unknown);
    end else begin
      $display("FAIL gate_width_change: bench errors from cycle %0d", first_error);
    end
    $finish;
  end

endmodule

// =============================================================================
// tb_top.sv : Two link ends back to back through the channel
// =============================================================================

module tb_top;

  import pyl_pkg::*;
  import pyl_tb_scoreboard_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int unsigned END_A = 0;
  localparam int unsigned END_B = 1;
  localparam int unsigned AB    = 0;
  localparam int unsigned BA    = 1;

  // Register map
  localparam logic [11:0] REG_ID             = 12'h000;
  localparam logic [11:0] REG_CTRL           = 12'h004;
  localparam logic [11:0] REG_STATUS         = 12'h008;
  localparam logic [11:0] REG_IRQ_STATUS     = 12'h00C;
  localparam logic [11:0] REG_IRQ_ENABLE     = 12'h010;
  localparam logic [11:0] REG_HOLD           = 12'h014;
  localparam logic [11:0] REG_ACK_BOUND      = 12'h018;
  localparam logic [11:0] REG_REPLAY_TIMEOUT = 12'h01C;
  localparam logic [11:0] REG_NAK_TIMEOUT    = 12'h020;
  localparam logic [11:0] REG_IDLE_COUNT     = 12'h024;
  localparam logic [11:0] REG_INIT_PERIOD    = 12'h028;
  localparam logic [11:0] REG_WIDTH_TIMEOUT  = 12'h02C;
  localparam logic [11:0] REG_CREDIT_TIMEOUT = 12'h030;
  localparam logic [11:0] REG_QUIET          = 12'h034;
  localparam logic [11:0] REG_COUNTERS       = 12'h100;
  localparam logic [31:0] ID_VALUE           = 32'h504C4C01;
  localparam logic [31:0] CTRL_RESET         = 32'h00000102;
  localparam int unsigned CTRL_STANDBY_BIT   = 8;
  localparam int unsigned CTRL_WAKE_BIT      = 9;
  localparam int unsigned COUNTERS           = 24;
  localparam int unsigned QUIET_RESET        = 512;
  localparam int unsigned RX_ABORT_BIT       = 4;

  // STATUS fields
  localparam logic [2:0]  STATE_UP           = 3'd2;
  localparam logic [2:0]  STATE_RETRAIN      = 3'd3;
  localparam logic [2:0]  STATE_STANDBY      = 3'd4;
  localparam logic [2:0]  STATE_WAKE         = 3'd5;
  localparam int unsigned STATUS_EIDLE_REQ   = 24;

  // Counters
  localparam int unsigned CNT_FEC_CORR0    = 0;
  localparam int unsigned CNT_FEC_UNCORR   = 3;
  localparam int unsigned CNT_CRC_FAIL     = 4;
  localparam int unsigned CNT_FRAME_ERR    = 5;
  localparam int unsigned CNT_PROTO_DROP   = 7;
  localparam int unsigned CNT_ACK_BAD      = 8;
  localparam int unsigned CNT_MALFORMED    = 9;
  localparam int unsigned CNT_TX_INIT      = 13;
  localparam int unsigned CNT_TX_REPLAY    = 14;
  localparam int unsigned CNT_REPLAY_TIMEOUT = 18;
  localparam int unsigned CNT_RETRAIN      = 19;
  localparam int unsigned CNT_PEER_RESET   = 20;
  localparam int unsigned CNT_WIDTH_CHANGE = 21;
  localparam int unsigned CNT_LINK_UP      = 23;

  // Interrupt sources
  localparam int unsigned IRQ_LINK_UP   = 0;
  localparam int unsigned IRQ_MALFORMED = 3;

  // Each test line names a kind by its prefix
  localparam int unsigned KIND_COUNT = 26;
  localparam string KINDS[KIND_COUNT] = '{
    "traffic", "fec_correct", "backpressure", "malformed", "latency", "latency_load", "reset",
    "apb_regs", "no_init", "noisy", "idle_power", "width_change", "width_cross", "retrain",
    "standby_stall", "idle_parked", "wake", "fec_exact", "standby_poll", "standby_replay",
    "replay_error", "standby_wake_race", "init_both_reset", "init_peer_reset", "width_tag_widen",
    "width_tag_narrow"
  };

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================
  logic        clk;
  logic        rst_a_n;
  logic        rst_b_n;
  logic [63:0] cycle;

  // A falling reset edge before the first clock, so the asynchronous reset
  // acts whatever the initial state
  initial begin
    clk     = 1'b0;
    rst_a_n = 1'b1;
    rst_b_n = 1'b1;
    cycle   = '0;
    #1;
    rst_a_n = 1'b0;
    rst_b_n = 1'b0;
  end

  always #2 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Nets of both ends
  // ===========================================================================
  logic [AXIS_DATA_W-1:0]        s_tdata[2];
  logic [AXIS_KEEP_W-1:0]        s_tkeep[2];
  logic [AXIS_TX_USER_W-1:0]     s_tuser[2];
  logic                          s_tlast[2];
  logic                          s_tvalid[2];
  logic                          s_tready[2];
  logic [AXIS_DATA_W-1:0]        m_tdata[2];
  logic [AXIS_KEEP_W-1:0]        m_tkeep[2];
  logic [AXIS_RX_USER_W-1:0]     m_tuser[2];
  logic                          m_tlast[2];
  logic                          m_tvalid[2];
  logic                          m_tready[2];
  logic [APB_ADDR_W-1:0]         paddr[2];
  logic                          psel[2];
  logic                          penable[2];
  logic                          pwrite[2];
  logic [APB_DATA_W-1:0]         pwdata[2];
  logic [APB_STRB_W-1:0]         pstrb[2];
  logic [2:0]                    pprot[2];
  logic [APB_DATA_W-1:0]         prdata[2];
  logic                          pready[2];
  logic                          pslverr[2];
  logic                          irq[2];
  logic                          link_up[2];
  logic [LANES-1:0][LANE_W-1:0]  tx_data[2];
  lane_mask_t                    tx_valid[2];
  logic [LANES-1:0][LANE_W-1:0]  rx_data[2];
  lane_mask_t                    rx_valid[2];
  lane_mask_t                    lane_en[2];
  lane_mask_t                    lane_ready[2];
  logic                          eidle_req[2];
  logic                          eidle_ack[2];
  logic                          rst_n[2];

  assign rst_n[END_A] = rst_a_n;
  assign rst_n[END_B] = rst_b_n;

  // ===========================================================================
  // Link ends
  // ===========================================================================
  pyl_link u_a (
    .clk_i            (clk),
    .rst_ni           (rst_a_n),
    .s_axis_tdata_i   (s_tdata[END_A]),
    .s_axis_tkeep_i   (s_tkeep[END_A]),
    .s_axis_tuser_i   (s_tuser[END_A]),
    .s_axis_tlast_i   (s_tlast[END_A]),
    .s_axis_tvalid_i  (s_tvalid[END_A]),
    .s_axis_tready_o  (s_tready[END_A]),
    .m_axis_tdata_o   (m_tdata[END_A]),
    .m_axis_tkeep_o   (m_tkeep[END_A]),
    .m_axis_tuser_o   (m_tuser[END_A]),
    .m_axis_tlast_o   (m_tlast[END_A]),
    .m_axis_tvalid_o  (m_tvalid[END_A]),
    .m_axis_tready_i  (m_tready[END_A]),
    .paddr_i          (paddr[END_A]),
    .psel_i           (psel[END_A]),
    .penable_i        (penable[END_A]),
    .pwrite_i         (pwrite[END_A]),
    .pwdata_i         (pwdata[END_A]),
    .pstrb_i          (pstrb[END_A]),
    .pprot_i          (pprot[END_A]),
    .prdata_o         (prdata[END_A]),
    .pready_o         (pready[END_A]),
    .pslverr_o        (pslverr[END_A]),
    .irq_o            (irq[END_A]),
    .link_up_o        (link_up[END_A]),
    .phy_tx_data_o    (tx_data[END_A]),
    .phy_tx_valid_o   (tx_valid[END_A]),
    .phy_rx_data_i    (rx_data[END_A]),
    .phy_rx_valid_i   (rx_valid[END_A]),
    .phy_lane_en_o    (lane_en[END_A]),
    .phy_lane_ready_i (lane_ready[END_A]),
    .phy_eidle_req_o  (eidle_req[END_A]),
    .phy_eidle_ack_i  (eidle_ack[END_A])
  );

  pyl_link u_b (
    .clk_i            (clk),
    .rst_ni           (rst_b_n),
    .s_axis_tdata_i   (s_tdata[END_B]),
    .s_axis_tkeep_i   (s_tkeep[END_B]),
    .s_axis_tuser_i   (s_tuser[END_B]),
    .s_axis_tlast_i   (s_tlast[END_B]),
    .s_axis_tvalid_i  (s_tvalid[END_B]),
    .s_axis_tready_o  (s_tready[END_B]),
    .m_axis_tdata_o   (m_tdata[END_B]),
    .m_axis_tkeep_o   (m_tkeep[END_B]),
    .m_axis_tuser_o   (m_tuser[END_B]),
    .m_axis_tlast_o   (m_tlast[END_B]),
    .m_axis_tvalid_o  (m_tvalid[END_B]),
    .m_axis_tready_i  (m_tready[END_B]),
    .paddr_i          (paddr[END_B]),
    .psel_i           (psel[END_B]),
    .penable_i        (penable[END_B]),
    .pwrite_i         (pwrite[END_B]),
    .pwdata_i         (pwdata[END_B]),
    .pstrb_i          (pstrb[END_B]),
    .pprot_i          (pprot[END_B]),
    .prdata_o         (prdata[END_B]),
    .pready_o         (pready[END_B]),
    .pslverr_o        (pslverr[END_B]),
    .irq_o            (irq[END_B]),
    .link_up_o        (link_up[END_B]),
    .phy_tx_data_o    (tx_data[END_B]),
    .phy_tx_valid_o   (tx_valid[END_B]),
    .phy_rx_data_i    (rx_data[END_B]),
    .phy_rx_valid_i   (rx_valid[END_B]),
    .phy_lane_en_o    (lane_en[END_B]),
    .phy_lane_ready_i (lane_ready[END_B]),
    .phy_eidle_req_o  (eidle_req[END_B]),
    .phy_eidle_ack_i  (eidle_ack[END_B])
  );

  // ===========================================================================
  // Bus-functional models
  // ===========================================================================
  pyl_tb_axis_src #(
    .DIR(AB)
  ) u_src_a (
    .clk_i    (clk),
    .rst_ni   (rst_a_n),
    .cycle_i  (cycle),
    .tdata_o  (s_tdata[END_A]),
    .tkeep_o  (s_tkeep[END_A]),
    .tuser_o  (s_tuser[END_A]),
    .tlast_o  (s_tlast[END_A]),
    .tvalid_o (s_tvalid[END_A]),
    .tready_i (s_tready[END_A])
  );

  pyl_tb_axis_src #(
    .DIR(BA)
  ) u_src_b (
    .clk_i    (clk),
    .rst_ni   (rst_b_n),
    .cycle_i  (cycle),
    .tdata_o  (s_tdata[END_B]),
    .tkeep_o  (s_tkeep[END_B]),
    .tuser_o  (s_tuser[END_B]),
    .tlast_o  (s_tlast[END_B]),
    .tvalid_o (s_tvalid[END_B]),
    .tready_i (s_tready[END_B])
  );

  pyl_tb_axis_sink #(
    .DIR(BA)
  ) u_sink_a (
    .clk_i    (clk),
    .rst_ni   (rst_a_n),
    .cycle_i  (cycle),
    .tdata_i  (m_tdata[END_A]),
    .tkeep_i  (m_tkeep[END_A]),
    .tuser_i  (m_tuser[END_A]),
    .tlast_i  (m_tlast[END_A]),
    .tvalid_i (m_tvalid[END_A]),
    .tready_o (m_tready[END_A])
  );

  pyl_tb_axis_sink #(
    .DIR(AB)
  ) u_sink_b (
    .clk_i    (clk),
    .rst_ni   (rst_b_n),
    .cycle_i  (cycle),
    .tdata_i  (m_tdata[END_B]),
    .tkeep_i  (m_tkeep[END_B]),
    .tuser_i  (m_tuser[END_B]),
    .tlast_i  (m_tlast[END_B]),
    .tvalid_i (m_tvalid[END_B]),
    .tready_o (m_tready[END_B])
  );

  pyl_tb_apb #(
    .NAME("apb A")
  ) u_apb_a (
    .clk_i     (clk),
    .paddr_o   (paddr[END_A]),
    .psel_o    (psel[END_A]),
    .penable_o (penable[END_A]),
    .pwrite_o  (pwrite[END_A]),
    .pwdata_o  (pwdata[END_A]),
    .pstrb_o   (pstrb[END_A]),
    .pprot_o   (pprot[END_A]),
    .prdata_i  (prdata[END_A]),
    .pready_i  (pready[END_A]),
    .pslverr_i (pslverr[END_A])
  );

  pyl_tb_apb #(
    .NAME("apb B")
  ) u_apb_b (
    .clk_i     (clk),
    .paddr_o   (paddr[END_B]),
    .psel_o    (psel[END_B]),
    .penable_o (penable[END_B]),
    .pwrite_o  (pwrite[END_B]),
    .pwdata_o  (pwdata[END_B]),
    .pstrb_o   (pstrb[END_B]),
    .pprot_o   (pprot[END_B]),
    .prdata_i  (prdata[END_B]),
    .pready_i  (pready[END_B]),
    .pslverr_i (pslverr[END_B])
  );

  pyl_tb_phy_channel u_chan (
    .clk_i          (clk),
    .cycle_i        (cycle),
    .a_rst_ni       (rst_a_n),
    .a_tx_data_i    (tx_data[END_A]),
    .a_tx_valid_i   (tx_valid[END_A]),
    .a_rx_data_o    (rx_data[END_A]),
    .a_rx_valid_o   (rx_valid[END_A]),
    .a_lane_en_i    (lane_en[END_A]),
    .a_lane_ready_o (lane_ready[END_A]),
    .a_eidle_req_i  (eidle_req[END_A]),
    .a_eidle_ack_o  (eidle_ack[END_A]),
    .b_rst_ni       (rst_b_n),
    .b_tx_data_i    (tx_data[END_B]),
    .b_tx_valid_i   (tx_valid[END_B]),
    .b_rx_data_o    (rx_data[END_B]),
    .b_rx_valid_o   (rx_valid[END_B]),
    .b_lane_en_i    (lane_en[END_B]),
    .b_lane_ready_o (lane_ready[END_B]),
    .b_eidle_req_i  (eidle_req[END_B]),
    .b_eidle_ack_o  (eidle_ack[END_B])
  );

  pyl_tb_watchdog u_watchdog (
    .clk_i   (clk),
    .cycle_i (cycle)
  );

  // ===========================================================================
  // Monitors
  // ===========================================================================
  unit_vec_t       unit_en[2];
  longint unsigned power_unit[UNITS];
  bit              power_on;
  longint unsigned power_cycles;
  longint unsigned power_enables;
  longint unsigned last_activity[2];
  bit              standby_on;
  longint unsigned standby_entries[2];
  longint unsigned standby_delay_max[2];
  longint unsigned standby_delay_last[2];
  bit              parked_watch;
  longint unsigned parked_breaks[2];
  longint unsigned stall_standby[2];
  logic            eidle_req_q[2];
  longint unsigned init_at_up[2];
  bit              init_up_seen[2];
  logic            irq_q[2];
  bit              quiet_watch;
  longint unsigned quiet_start[2];
  longint unsigned quiet_max[2];
  bit              release_watch;
  longint unsigned releases[2];
  longint unsigned apb_last[2];
  logic [11:0]     apb_last_addr[2];
  bit              apb_last_write[2];
  longint unsigned port_last[2];

  assign unit_en[END_A] = u_a.unit_en;
  assign unit_en[END_B] = u_b.unit_en;

  initial begin
    power_on      = 1'b0;
    standby_on    = 1'b0;
    parked_watch  = 1'b0;
    power_cycles  = 0;
    power_enables = 0;
    foreach (power_unit[u]) power_unit[u] = 0;
    for (int e = 0; e < 2; e++) begin
      last_activity[e]     = 0;
      standby_entries[e]   = 0;
      standby_delay_max[e] = 0;
      standby_delay_last[e] = 0;
      parked_breaks[e]     = 0;
      stall_standby[e]     = 0;
      eidle_req_q[e]       = 1'b1;
      init_at_up[e]        = 0;
      init_up_seen[e]      = 1'b0;
      irq_q[e]             = 1'b0;
      quiet_start[e]       = 0;
      quiet_max[e]         = 0;
      releases[e]          = 0;
      apb_last[e]          = 0;
      apb_last_addr[e]     = '0;
      apb_last_write[e]    = 1'b0;
      port_last[e]         = 0;
    end
    quiet_watch   = 1'b0;
    release_watch = 1'b0;
  end

  // Pin trace for debugging, printed on every change
  bit         trace_phy;
  logic [63:0] trace_last;
  logic [63:0] trace_now;

  initial trace_phy = $test$plusargs("trace_phy");

  always @(posedge clk) begin
    if (trace_phy) begin
      trace_now = {tx_valid[END_A], rx_valid[END_A], lane_en[END_A], lane_ready[END_A],
                   tx_valid[END_B], rx_valid[END_B], lane_en[END_B], 2'b00,
                   eidle_req[END_A], eidle_ack[END_A], eidle_req[END_B], eidle_ack[END_B],
                   rst_a_n, rst_b_n};
      if (trace_now != trace_last) begin
        $display("PHY %0d A tx %02h rx %02h en %02h rdy %02h req %0b ack %0b | B tx %02h rx %02h en %02h req %0b ack %0b",
                 cycle, tx_valid[END_A], rx_valid[END_A], lane_en[END_A], lane_ready[END_A],
                 eidle_req[END_A], eidle_ack[END_A], tx_valid[END_B], rx_valid[END_B],
                 lane_en[END_B], eidle_req[END_B], eidle_ack[END_B]);
      end
      trace_last = trace_now;
    end
  end

  always @(posedge clk) begin
    // Summed unit clock enables
    if (power_on) begin
      power_cycles++;
      power_enables += $countones(unit_en[END_A]) + $countones(unit_en[END_B]);
      for (int u = 0; u < UNITS; u++) begin
        power_unit[u] += longint'(unit_en[END_A][u]) + longint'(unit_en[END_B][u]);
      end
    end

    for (int e = 0; e < 2; e++) begin
      bit apb_access;
      bit wake_write;
      bit port_busy;

      // Register accesses, and writes of 1 to CTRL.WAKE
      apb_access = psel[e] && penable[e] && pready[e];
      wake_write = apb_access && pwrite[e] && paddr[e] == REG_CTRL && pstrb[e][1] &&
                   pwdata[e][CTRL_WAKE_BIT];
      if (apb_access) begin
        apb_last[e]       = cycle;
        apb_last_addr[e]  = paddr[e];
        apb_last_write[e] = pwrite[e];
      end

      // Idle condition seen from the ports. The idle count restarts on a wake
      // write and runs only once the PHY has finished waking the end.
      port_busy = tx_valid[e] != '0 || rx_valid[e] != '0 || s_tvalid[e] || m_tvalid[e];
      if (port_busy) port_last[e] = cycle;
      if (port_busy || wake_write || eidle_ack[e] || !rst_n[e]) begin
        last_activity[e] = cycle;
      end

      // Longest stretch without port activity
      if (!quiet_watch || port_busy) quiet_start[e] = cycle;
      else if (cycle - quiet_start[e] > quiet_max[e]) quiet_max[e] = cycle - quiet_start[e];

      // Electrical idle released, with the last register access before it
      if (release_watch && rst_n[e] && !eidle_req[e] && eidle_req_q[e]) begin
        releases[e]++;
        if (releases[e] <= 5) begin
          $display("INFO cycle %0d: end %s released electrical idle; last APB access (write %0b) to 0x%03h at cycle %0d, last port activity at cycle %0d",
                   cycle, e == END_A ? "A" : "B", apb_last_write[e], apb_last_addr[e],
                   apb_last[e], port_last[e]);
        end
      end

      // Init flits already sent when the end went up
      if (irq[e] && !irq_q[e] && !init_up_seen[e]) begin
        init_up_seen[e] = 1'b1;
        init_at_up[e]   = u_chan.flits_of_type[e][FLIT_INIT];
      end
      irq_q[e] = irq[e];

      // Standby entry time
      if (standby_on && eidle_req[e] && !eidle_req_q[e] && rst_n[e]) begin
        standby_entries[e]++;
        standby_delay_last[e] = cycle - last_activity[e];
        if (cycle - last_activity[e] > standby_delay_max[e]) begin
          standby_delay_max[e] = cycle - last_activity[e];
        end
      end

      // Parked ends stay parked
      if (parked_watch && !eidle_req[e]) parked_breaks[e]++;

      // No standby with a beat waiting at the receive port
      if (eidle_req[e] && m_tvalid[e] && rst_n[e]) stall_standby[e]++;

      eidle_req_q[e] = eidle_req[e];
    end
  end

  // ===========================================================================
  // Test state
  // ===========================================================================
  string           test_name;
  string           kind;
  longint unsigned seed;
  string           failure;
  int unsigned     param_msgs;
  int unsigned     param_width;
  int unsigned     param_cycles;
  int unsigned     param_load;
  int unsigned     param_ready;
  int unsigned     param_wake;
  int unsigned     param_byte_ppm;
  int unsigned     param_flit_ppm;
  int unsigned     param_idle;
  int unsigned     param_replay;
  int unsigned     param_kinds;
  string           param_end;
  int unsigned     param_reset;
  string           param_stuck;

  longint unsigned fail_count;

  function automatic void fail(string reason);
    fail_count++;
    if (failure == "") failure = reason;
    $display("ERROR %0t cycle %0d: %s", $time, cycle, reason);
  endfunction

  function automatic void measure(string name, real value, string target);
    $display("MEASURE %s %0.4f %s", name, value, target);
  endfunction

  function automatic width_e width_code(int unsigned lanes);
    case (lanes)
      8:       return WIDTH_X8;
      4:       return WIDTH_X4;
      default: return WIDTH_X2;
    endcase
  endfunction

  // ===========================================================================
  // Register access per end
  // ===========================================================================
  task automatic apb_read(input int unsigned e, input logic [11:0] addr,
                          output logic [31:0] data, input bit expect_error = 1'b0);
    if (e == END_A) u_apb_a.read(addr, data, expect_error);
    else u_apb_b.read(addr, data, expect_error);
  endtask

  task automatic apb_write(input int unsigned e, input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hf, input bit expect_error = 1'b0);
    if (e == END_A) u_apb_a.write(addr, data, strb, expect_error);
    else u_apb_b.write(addr, data, strb, expect_error);
  endtask

  task automatic apb_check(input int unsigned e, input logic [11:0] addr,
                           input logic [31:0] expected);
    if (e == END_A) u_apb_a.check(addr, expected);
    else u_apb_b.check(addr, expected);
  endtask

  task automatic read_counter(input int unsigned e, input int unsigned k,
                              output logic [31:0] value);
    apb_read(e, REG_COUNTERS + 12'(4 * k), value);
  endtask

  task automatic read_status(input int unsigned e, output logic [31:0] value);
    apb_read(e, REG_STATUS, value);
  endtask

  task automatic set_ctrl(input int unsigned e, input int unsigned lanes, input bit standby);
    logic [31:0] value;
    value                   = '0;
    value[1:0]              = width_code(lanes);
    value[CTRL_STANDBY_BIT] = standby;
    apb_write(e, REG_CTRL, value);
  endtask

  task automatic wait_cycles(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // ===========================================================================
  // Reset and bring-up
  // ===========================================================================
  // Values of the port table while the end is in reset
  task automatic check_reset_ports(input int unsigned e);
    if (s_tready[e]) fail($sformatf("end %0d: s_axis_tready_o high in reset", e));
    if (m_tvalid[e]) fail($sformatf("end %0d: m_axis_tvalid_o high in reset", e));
    if (pready[e]) fail($sformatf("end %0d: pready_o high in reset", e));
    if (tx_valid[e] != '0) fail($sformatf("end %0d: phy_tx_valid_o nonzero in reset", e));
    if (irq[e]) fail($sformatf("end %0d: irq_o high in reset", e));
    if (lane_en[e] != 8'h03) fail($sformatf("end %0d: phy_lane_en_o %02h in reset", e, lane_en[e]));
    if (!eidle_req[e]) fail($sformatf("end %0d: phy_eidle_req_o low in reset", e));
  endtask

  // Release synchronously, with a read of ID in the first cycle after release
  task automatic release_reset(input bit end_a, input bit end_b);
    logic [31:0] id_a;
    logic [31:0] id_b;
    id_a = ID_VALUE;
    id_b = ID_VALUE;
    @(posedge clk);
    if (end_a) rst_a_n <= 1'b1;
    if (end_b) rst_b_n <= 1'b1;
    fork
      if (end_a) u_apb_a.read(REG_ID, id_a);
      if (end_b) u_apb_b.read(REG_ID, id_b);
    join
    if (id_a != ID_VALUE) fail($sformatf("end A: ID %08h in the first cycle after reset", id_a));
    if (id_b != ID_VALUE) fail($sformatf("end B: ID %08h in the first cycle after reset", id_b));
  endtask

  // Reset low for the given number of cycles, at least two so that the port
  // values of reset can be checked
  task automatic reset_end(input int unsigned e, input int unsigned cycles);
    @(posedge clk);
    if (e == END_A) rst_a_n <= 1'b0;
    else rst_b_n <= 1'b0;
    wait_cycles((cycles > 2) ? cycles - 1 : 1);
    check_reset_ports(e);
    release_reset(e == END_A, e == END_B);
  endtask

  task automatic wait_up(input int unsigned limit);
    logic [31:0]     status_a;
    logic [31:0]     status_b;
    longint unsigned start;
    start = cycle;
    do begin
      read_status(END_A, status_a);
      read_status(END_B, status_b);
      if (cycle - start > limit) begin
        fail($sformatf("link not up after %0d cycles (STATUS A %08h B %08h)", limit, status_a,
                       status_b));
        return;
      end
    end while (status_a[2:0] != LINK_UP || status_b[2:0] != LINK_UP);
  endtask

  function automatic bit state_ok(logic [31:0] status, bit parked_ok);
    return status[2:0] == LINK_UP || (parked_ok && status[2:0] == STATE_STANDBY);
  endfunction

  // With standby enabled and a short idle count, both ends can park at the
  // new width between two polls, so a parked end counts when parked_ok is set
  task automatic wait_width(input int unsigned lanes, input int unsigned limit,
                            input bit parked_ok = 1'b0);
    logic [31:0]     status_a;
    logic [31:0]     status_b;
    longint unsigned start;
    width_e          code;
    code  = width_code(lanes);
    start = cycle;
    do begin
      read_status(END_A, status_a);
      read_status(END_B, status_b);
      if (cycle - start > limit) begin
        fail($sformatf("width x%0d not reached after %0d cycles (STATUS A %08h B %08h)", lanes,
                       limit, status_a, status_b));
        return;
      end
    end while (!state_ok(status_a, parked_ok) || !state_ok(status_b, parked_ok) ||
               status_a[5:4] != code || status_b[5:4] != code ||
               status_a[7:6] != code || status_b[7:6] != code ||
               status_a[26] || status_b[26]);
    expect_link_up($sformatf("at x%0d", lanes));
  endtask

  task automatic bring_up(input int unsigned lanes, input bit standby);
    wait_cycles(20);
    check_reset_ports(END_A);
    check_reset_ports(END_B);
    release_reset(1'b1, 1'b1);
    set_ctrl(END_A, lanes, standby);
    set_ctrl(END_B, lanes, standby);
    wait_up(20000);
    wait_width(lanes, 20000);
  endtask

  // ===========================================================================
  // Drain limit under receive backpressure
  // ===========================================================================
  localparam int unsigned DRAIN_SETTLE = 20000;

  // Mean cycles per beat taken by a sink. Each free cycle starts a stall of
  // 1 to stall_max cycles with a chance of stall_permille, and is otherwise
  // ready with a chance of ready_percent.
  function automatic real sink_beat_cycles(int unsigned ready_percent,
                                           int unsigned stall_permille,
                                           int unsigned stall_max);
    real stall_chance;
    real stall_cycles;
    real ready_chance;
    stall_chance = real'(stall_permille) / 1000.0;
    stall_cycles = (stall_max == 0) ? 0.0 : 1.0 + real'(stall_max + 1) / 2.0;
    ready_chance = (ready_percent >= 100) ? 1.0 : real'(ready_percent) / 100.0;
    return (stall_chance * stall_cycles + 1.0 - stall_chance) /
           ((1.0 - stall_chance) * ready_chance);
  endfunction

  // The receive port sends a flit's slots in beats of up to four and never
  // mixes two flits in a beat, so a message of n slots takes at most n/4
  // rounded up, plus one beat where it spans two flits
  function automatic real message_beats(int unsigned min_len, int unsigned max_len);
    real total;
    total = 0.0;
    for (int unsigned n = min_len; n <= max_len; n++) begin
      total += real'((n + BEAT_SLOTS - 1) / BEAT_SLOTS + 1);
    end
    return total / real'(max_len - min_len + 1);
  endfunction

  // Cycles to deliver the given messages each way when the sinks are slower
  // than the link
  function automatic longint unsigned sink_drain_limit(longint unsigned messages);
    real beat_cycles;
    beat_cycles = sink_beat_cycles(u_sink_a.ready_percent, u_sink_a.stall_percent,
                                   u_sink_a.stall_max);
    if (sink_beat_cycles(u_sink_b.ready_percent, u_sink_b.stall_percent, u_sink_b.stall_max) >
        beat_cycles) begin
      beat_cycles = sink_beat_cycles(u_sink_b.ready_percent, u_sink_b.stall_percent,
                                     u_sink_b.stall_max);
    end
    return DRAIN_SETTLE + longint'(real'(messages) * beat_cycles *
                                   message_beats(u_src_a.min_len, u_src_a.max_len));
  endfunction

  // ===========================================================================
  // Traffic helpers
  // ===========================================================================
  task automatic start_traffic(input int unsigned messages_a, input int unsigned messages_b);
    if (messages_a != 0) u_src_a.start(messages_a);
    if (messages_b != 0) u_src_b.start(messages_b);
  endtask

  task automatic wait_drained(input int unsigned limit);
    longint unsigned start;
    start = cycle;
    while (!(u_src_a.done() && u_src_b.done() && sb_pending(AB) == 0 && sb_pending(BA) == 0)) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("traffic not drained after %0d cycles (pending %0d and %0d)", limit,
                       sb_pending(AB), sb_pending(BA)));
        return;
      end
    end
  endtask

  task automatic wait_parked(input int unsigned limit);
    longint unsigned start;
    start = cycle;
    while (!(eidle_req[END_A] && eidle_ack[END_A] && eidle_req[END_B] && eidle_ack[END_B])) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("ends not parked after %0d cycles", limit));
        return;
      end
    end
    expect_link_up("in standby");
  endtask

  // Error and framing counters that must stay at zero on a clean link
  task automatic check_clean_counters(input int unsigned e);
    logic [31:0] value;
    int unsigned list[5];
    list = '{CNT_FEC_UNCORR, CNT_CRC_FAIL, CNT_FRAME_ERR, CNT_PROTO_DROP, CNT_ACK_BAD};
    foreach (list[i]) begin
      read_counter(e, list[i], value);
      if (value != 0) fail($sformatf("end %0d: counter %0d is %0d on a clean link", e, list[i], value));
    end
  endtask

  function automatic real slots_per_cycle(int unsigned dir);
    if (last_delivery[dir] <= first_delivery[dir]) return 0.0;
    return real'(delivered_slots[dir]) / real'(last_delivery[dir] - first_delivery[dir]);
  endfunction

  // ===========================================================================
  // Link-up output
  // ===========================================================================
  // Checked in every test: low in reset, high whenever a beat other than an
  // abort is first offered at the receive port, and in step with the state
  // that STATUS reports for the cycle before the setup phase of its read
  logic            link_up_q[2];
  logic            rst_n_q[2];
  logic            m_held_q[2];
  longint unsigned link_up_rises[2];
  longint unsigned link_up_falls[2];
  longint unsigned link_up_rise_at[2];
  longint unsigned link_up_fall_at[2];
  longint unsigned link_up_eidle[2];
  longint unsigned reset_start[2];
  longint unsigned reset_release[2];
  longint unsigned init_sent_q[2];
  longint unsigned init_after_reset[2];
  bit              init_watch[2];
  longint unsigned abort_since[2];
  longint unsigned abort_first[2];
  bit              status_pending[2];
  logic            status_link_up[2];
  longint unsigned status_checks[2];

  initial begin
    for (int e = 0; e < 2; e++) begin
      link_up_q[e]        = 1'b0;
      rst_n_q[e]          = 1'b1;
      m_held_q[e]         = 1'b0;
      link_up_rises[e]    = 0;
      link_up_falls[e]    = 0;
      link_up_rise_at[e]  = 0;
      link_up_fall_at[e]  = 0;
      link_up_eidle[e]    = 0;
      reset_start[e]      = 0;
      reset_release[e]    = 0;
      init_sent_q[e]      = 0;
      init_after_reset[e] = 0;
      init_watch[e]       = 1'b0;
      abort_since[e]      = 0;
      abort_first[e]      = 0;
      status_pending[e]   = 1'b0;
      status_link_up[e]   = 1'b0;
      status_checks[e]    = 0;
    end
  end

  function automatic bit state_is_up(logic [2:0] state);
    return state == STATE_UP || state == STATE_RETRAIN || state == STATE_STANDBY ||
           state == STATE_WAKE;
  endfunction

  always @(posedge clk) begin
    for (int e = 0; e < 2; e++) begin
      string name;
      bit    offered;
      name = (e == END_A) ? "A" : "B";

      // Reset edges, and the first init flit that the end sends after a reset
      if (!rst_n[e] && rst_n_q[e]) begin
        reset_start[e] = cycle;
        init_watch[e]  = 1'b1;
      end
      if (rst_n[e] && !rst_n_q[e]) reset_release[e] = cycle;
      if (init_watch[e] && rst_n[e] && u_chan.flits_of_type[e][FLIT_INIT] != init_sent_q[e]) begin
        init_after_reset[e] = cycle;
        init_watch[e]       = 1'b0;
      end
      init_sent_q[e] = u_chan.flits_of_type[e][FLIT_INIT];

      // Level
      if (!rst_n[e] && link_up[e] !== 1'b0) begin
        fail($sformatf("end %s: link_up_o is %b in reset", name, link_up[e]));
      end
      if (rst_n[e] && $isunknown(link_up[e])) fail($sformatf("end %s: link_up_o unknown", name));
      if (link_up[e] === 1'b1 && link_up_q[e] !== 1'b1) begin
        link_up_rises[e]++;
        link_up_rise_at[e] = cycle;
      end
      if (link_up[e] !== 1'b1 && link_up_q[e] === 1'b1) begin
        link_up_falls[e]++;
        link_up_fall_at[e] = cycle;
      end
      if (link_up[e] === 1'b1 && eidle_ack[e]) link_up_eidle[e]++;

      // Beats first offered at the receive port
      offered = rst_n[e] && m_tvalid[e] && !m_held_q[e];
      if (offered && m_tuser[e][RX_ABORT_BIT]) begin
        if (abort_first[e] == 0 && abort_since[e] != 0 && cycle >= abort_since[e]) begin
          abort_first[e] = cycle;
        end
      end else if (offered && link_up[e] !== 1'b1) begin
        fail($sformatf("end %s: receive beat offered with link_up_o low", name));
      end
      m_held_q[e] = rst_n[e] && m_tvalid[e] && !m_tready[e];

      // STATUS reads, whose data shows the cycle before the setup phase
      if (!rst_n[e]) status_pending[e] = 1'b0;
      if (status_pending[e] && psel[e] && penable[e] && pready[e]) begin
        status_pending[e] = 1'b0;
        status_checks[e]++;
        if (state_is_up(prdata[e][2:0]) != status_link_up[e]) begin
          fail($sformatf("end %s: STATUS state %0d read while link_up_o was %b", name,
                         prdata[e][2:0], status_link_up[e]));
        end
      end
      if (rst_n[e] && rst_n_q[e] && psel[e] && !penable[e] && !pwrite[e] &&
          paddr[e] == REG_STATUS) begin
        status_pending[e] = 1'b1;
        status_link_up[e] = link_up_q[e];
      end

      link_up_q[e] = link_up[e];
      rst_n_q[e]   = rst_n[e];
    end
  end

  // Both ends up, as the state after link-up, standby, wake, retrain and width
  // changes requires
  task automatic expect_link_up(input string when);
    for (int e = 0; e < 2; e++) begin
      if (link_up[e] !== 1'b1) begin
        fail($sformatf("end %s: link_up_o low %s", e == END_A ? "A" : "B", when));
      end
    end
  endtask

  // One rise at link-up and no fall since, for a test without a reset
  task automatic check_link_up_steady();
    for (int e = 0; e < 2; e++) begin
      string name;
      name = (e == END_A) ? "A" : "B";
      if (link_up_rises[e] != 1 || link_up_falls[e] != 0) begin
        fail($sformatf("end %s: link_up_o rose %0d and fell %0d times, expected once and never",
                       name, link_up_rises[e], link_up_falls[e]));
      end
      if (status_checks[e] == 0) fail($sformatf("end %s: no STATUS read checked link_up_o", name));
    end
    expect_link_up("at the end of the test");
  endtask

  // Reset of end e in mid-traffic. The reset end falls at its reset and comes
  // up no earlier than the quiet time after release. The other end falls when
  // it restarts on the reset end's init flit, before any abort beat and before
  // the reset end can come up, and rises again later.
  task automatic check_link_up_reset(input int unsigned e);
    int unsigned other;
    other = 1 - e;
    for (int x = 0; x < 2; x++) begin
      if (link_up_rises[x] != 2 || link_up_falls[x] != 1) begin
        fail($sformatf("end %0d: link_up_o rose %0d and fell %0d times across one reset", x,
                       link_up_rises[x], link_up_falls[x]));
      end
    end
    if (link_up_fall_at[e] != reset_start[e]) begin
      fail($sformatf("end %0d: link_up_o fell at cycle %0d, reset asserted at cycle %0d", e,
                     link_up_fall_at[e], reset_start[e]));
    end
    if (link_up_rise_at[e] < reset_release[e] + QUIET_RESET) begin
      fail($sformatf("end %0d: link_up_o rose %0d cycles after reset release", e,
                     link_up_rise_at[e] - reset_release[e]));
    end
    if (init_after_reset[e] == 0) begin
      fail($sformatf("end %0d: no init flit after its reset", e));
    end else if (link_up_fall_at[other] <= init_after_reset[e]) begin
      fail($sformatf("end %0d: link_up_o fell at cycle %0d, before the peer's init at cycle %0d",
                     other, link_up_fall_at[other], init_after_reset[e]));
    end
    if (abort_first[other] != 0 && abort_first[other] <= link_up_fall_at[other]) begin
      fail($sformatf("end %0d: abort beat at cycle %0d, link_up_o fell at cycle %0d", other,
                     abort_first[other], link_up_fall_at[other]));
    end
    if (link_up_fall_at[other] >= link_up_rise_at[e] ||
        link_up_rise_at[other] <= link_up_fall_at[other]) begin
      fail($sformatf("end %0d: link_up_o fell at cycle %0d and rose at %0d, peer up at %0d", other,
                     link_up_fall_at[other], link_up_rise_at[other], link_up_rise_at[e]));
    end
    measure("reset_link_up_fall_after_init", real'(link_up_fall_at[other] - init_after_reset[e]),
            "target report");
    measure("reset_link_up_low_cycles", real'(link_up_rise_at[other] - link_up_fall_at[other]),
            "target report");
    if (abort_first[other] != 0) begin
      measure("reset_abort_after_fall", real'(abort_first[other] - link_up_fall_at[other]),
              "target >0");
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  `include "tb_top_tests.svh"
  `include "tb_top_negotiation.svh"

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  bit setup_done;
  bit test_done;

  initial begin
    failure    = "";
    fail_count = 0;
    setup_done = 1'b0;
    test_done  = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "traffic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("msgs=%d", param_msgs)) param_msgs = 2000;
    if (!$value$plusargs("width=%d", param_width)) param_width = 8;
    if (!$value$plusargs("cycles=%d", param_cycles)) param_cycles = 20000;
    if (!$value$plusargs("load=%d", param_load)) param_load = 0;
    if (!$value$plusargs("ready=%d", param_ready)) param_ready = 100;
    if (!$value$plusargs("wake=%d", param_wake)) param_wake = 40;
    if (!$value$plusargs("byte_ppm=%d", param_byte_ppm)) param_byte_ppm = 0;
    if (!$value$plusargs("flit_ppm=%d", param_flit_ppm)) param_flit_ppm = 0;
    if (!$value$plusargs("idle=%d", param_idle)) param_idle = DEF_IDLE_COUNT;
    if (!$value$plusargs("replay=%d", param_replay)) param_replay = 0;
    if (!$value$plusargs("kinds=%d", param_kinds)) param_kinds = 15;
    if (!$value$plusargs("end=%s", param_end)) param_end = "a";
    if (!$value$plusargs("reset_cycles=%d", param_reset)) param_reset = 16;
    if (!$value$plusargs("stuck=%s", param_stuck)) param_stuck = "data";

    u_src_a.seed(seed);
    u_src_b.seed(seed);
    u_sink_a.seed(seed);
    u_sink_b.seed(seed);
    u_chan.seed(seed);
    for (int d = 0; d < 2; d++) begin
      channel_delay[d]    = u_chan.delay[d];
      u_chan.wake_time[d] = param_wake;
    end

    kind = "";
    for (int i = 0; i < KIND_COUNT; i++) begin
      if (test_name.len() >= KINDS[i].len() && KINDS[i].len() > kind.len() &&
          test_name.substr(0, KINDS[i].len() - 1) == KINDS[i]) begin
        kind = KINDS[i];
      end
    end

    if (kind == "") fail($sformatf("unknown test %s", test_name));
    else begin
      setup_done = 1'b1;
      wait (test_done);
      if (kind != "reset" && kind != "apb_regs" && kind != "init_both_reset" &&
          kind != "init_peer_reset") begin
        check_link_up_steady();
      end
    end

    if (failure == "" && errors != 0) failure = first_error;
    if (failure == "") $display("PASS %s", test_name);
    else $display("FAIL %s: %s", test_name, failure);
    $finish;
  end

  // Tests are split over several processes, because each process becomes one
  // C++ function whose compile time grows steeply with its size
  initial begin
    bit mine;
    wait (setup_done);
    mine = 1'b1;
    case (kind)
      "traffic":       test_traffic();
      "fec_correct":   test_fec_correct();
      "backpressure":  test_backpressure();
      "malformed":     test_malformed();
      "latency":       test_latency();
      "latency_load":  test_latency_load();
      "reset":         test_reset();
      "apb_regs":      test_apb_regs();
      "no_init":       test_no_init();
      default:         mine = 1'b0;
    endcase
    if (mine) test_done = 1'b1;
  end

  initial begin
    bit mine;
    wait (setup_done);
    mine = 1'b1;
    case (kind)
      "noisy":         test_noisy();
      "idle_power":    test_idle_power();
      "width_change":  test_width_change();
      "width_cross":   test_width_cross();
      "retrain":       test_retrain();
      "standby_stall": test_standby_stall();
      "idle_parked":   test_idle_parked();
      "wake":          test_wake();
      "fec_exact":     test_fec_exact();
      default:         mine = 1'b0;
    endcase
    if (mine) test_done = 1'b1;
  end

  initial begin
    bit mine;
    wait (setup_done);
    mine = 1'b1;
    case (kind)
      "standby_poll":      test_standby_poll();
      "standby_replay":    test_standby_replay();
      "replay_error":      test_replay_error();
      "standby_wake_race": test_standby_wake_race();
      default:             mine = 1'b0;
    endcase
    if (mine) test_done = 1'b1;
  end

  initial begin
    bit mine;
    wait (setup_done);
    mine = 1'b1;
    case (kind)
      "init_both_reset":  test_init_both_reset();
      "init_peer_reset":  test_init_peer_reset();
      "width_tag_widen":  test_width_tag_widen();
      "width_tag_narrow": test_width_tag_narrow();
      default:            mine = 1'b0;
    endcase
    if (mine) test_done = 1'b1;
  end

endmodule

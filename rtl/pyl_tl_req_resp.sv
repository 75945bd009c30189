// =============================================================================
// pyl_tl_req_resp.sv : Requester R return
// =============================================================================

module pyl_tl_req_resp
  import pyl_tl_pkg::*;
  import pyl_tl_req_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Arrival order of reads, and the entry being added to it
    input  logic       arr_valid_i,
    output logic       arr_ready_o,
    input  rd_arrive_t arr_i,
    input  logic       arr_empty_i,
    input  logic       new_valid_i,
    input  rd_arrive_t new_i,
    output logic       new_take_o,

    // First beat of the completion chunk being taken
    input logic [       1:0] up_lead_resp_i,
    input logic [DATA_W-1:0] lead_i,

    // Tag queries and releases
    output tag_t              rs_tag_o,
    input  tag_info_t         rs_info_i,
    input  logic       [31:0] rs_resp_i,
    input  cbuf_addr_t        rs_base_i,
    input  cbuf_addr_t        arr_base_i,
    input  res_t              rs_res_i,
    output logic              rs_done_o,
    output tag_t              rs_done_tag_o,
    output logic              res_done_o,
    output res_t              res_done_idx_o,

    // Completion buffer reads
    output logic  [CBUF_BANKS-1:0] rd_en_o,
    output logic  [CBUF_ROW_W-1:0] rd_row_o [CBUF_BANKS],
    input  slot_t                  rd_data_i[CBUF_BANKS],

    input logic [STAMP_W-1:0] p_done_i,

    // AXI4 R
    output logic   r_valid_o,
    input  logic   r_ready_i,
    output axi_r_t r_o,

    output logic txn_done_o,
    output logic slverr_o,
    output logic decerr_o,
    output logic busy_o
);

  `include "pyl_assert.svh"

  typedef struct packed {
    logic [ID_MAX_W-1:0] id;
    logic [1:0]          resp;
    logic                last;
    logic [5:0]          lane;
    logic [2:0]          size;
    logic                has_data;
    logic [1:0]          rotate;
  } r_pipe_t;

  // ===========================================================================
  // Current entry
  // ===========================================================================
  // An entry is one chunk, the beats a woken read held, the beats a timed-out
  // read never received, or a local answer. The read gives way after its
  // entry, so a completion of another read that arrives while it waits for
  // its next chunk goes first.
  logic cur_valid_d, cur_valid_q;
  rd_arrive_t cur_d, cur_q;
  logic [7:0] beat_d, beat_q;

  // A chunk that arrives while nothing waits skips the arrival queue and is
  // served in its arrival cycle, with its first beat taken from the intake
  // instead of the completion buffer.
  logic             fast;
  logic             serve_valid;
  rd_arrive_t       serve;
  logic       [7:0] serve_beat;

  assign fast        = new_valid_i && arr_empty_i && !cur_valid_q;
  assign serve_valid = cur_valid_q || fast;
  assign serve       = cur_valid_q ? cur_q : new_i;
  assign serve_beat  = cur_valid_q ? beat_q : 8'(serve.beat);

  logic [3:0] txn_beat;
  logic       wait_ok;
  logic       data_beat;
  logic       fill_beat;
  logic       entry_last;
  logic       last_beat;
  logic       issue;
  logic       finish;
  logic       txn_finish;
  logic [1:0] beat_resp;
  logic       pipe_ok;
  logic       fast_ok;

  assign rs_tag_o = serve.tag;
  assign txn_beat = serve_beat[3:0];

  always_comb begin
    wait_ok    = 1'b1;
    data_beat  = 1'b0;
    fill_beat  = 1'b0;
    entry_last = 1'b0;
    last_beat  = 1'b0;
    beat_resp  = RESP_SLVERR;
    if (serve.is_local) begin
      fill_beat  = 1'b1;
      entry_last = serve_beat == serve.local_answer.beats_m1;
      last_beat  = entry_last;
    end else begin
      wait_ok    = rs_info_i.relaxed || stamp_ok(p_done_i, serve.stamp);
      data_beat  = !serve.fill && wait_ok;
      fill_beat  = serve.fill;
      entry_last = 5'(txn_beat) + 5'd1 == serve.beat_end;
      last_beat  = txn_beat == rs_info_i.axlen;
      if (data_beat) begin
        beat_resp = fast ? up_lead_resp_i : rs_resp_i[{txn_beat, 1'b0}+:2];
      end
    end
  end

  // Beats feed the R pipeline or, served fast, R itself
  assign issue = serve_valid && (data_beat || fill_beat) && (fast ? fast_ok : pipe_ok);
  assign finish = issue && entry_last;
  assign txn_finish = finish && last_beat && !serve.is_local;

  assign arr_ready_o = !cur_valid_q || finish;
  assign new_take_o = fast;

  always_comb begin
    cur_valid_d = cur_valid_q;
    cur_d       = cur_q;
    beat_d      = beat_q;
    if (issue) begin
      beat_d = beat_q + 8'd1;
    end
    if (finish) begin
      cur_valid_d = 1'b0;
    end
    if (arr_valid_i && arr_ready_o) begin
      cur_valid_d = 1'b1;
      cur_d       = arr_i;
      beat_d      = arr_i.is_local ? 8'd0 : 8'(arr_i.beat);
    end else if (fast) begin
      cur_valid_d = !finish;
      cur_d       = new_i;
      beat_d      = 8'(new_i.beat) + 8'(issue);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_q       <= '0;
      beat_q      <= '0;
    end else begin
      cur_valid_q <= cur_valid_d;
      cur_q       <= cur_d;
      beat_q      <= beat_d;
    end
  end

  assign rs_done_o      = txn_finish;
  assign rs_done_tag_o  = serve.tag;
  assign res_done_o     = txn_finish;
  assign res_done_idx_o = rs_res_i;

  // ===========================================================================
  // Completion buffer read
  // ===========================================================================
  // The slot address of the next beat and the row of each bank are kept in
  // registers, because the macros need their read address early in the cycle.
  cbuf_addr_t                  slot_addr_d;
  cbuf_addr_t                  slot_addr_q;
  logic       [CBUF_ROW_W-1:0] row_d       [CBUF_BANKS];
  logic       [CBUF_ROW_W-1:0] row_q       [CBUF_BANKS];
  cbuf_addr_t                  serve_slots;
  cbuf_addr_t                  fast_addr;

  assign serve_slots = cbuf_addr_t'(beat_slots(rs_info_i.size));
  assign fast_addr   = rs_base_i + beat_offset(5'(new_i.beat), rs_info_i.size);

  always_comb begin
    slot_addr_d = slot_addr_q;
    if (arr_valid_i && arr_ready_o) begin
      slot_addr_d = arr_base_i;
    end else if (fast) begin
      slot_addr_d = issue ? fast_addr + serve_slots : fast_addr;
    end else if (issue) begin
      slot_addr_d = slot_addr_q + serve_slots;
    end
    for (int b = 0; b < CBUF_BANKS; b++) begin
      row_d[b] = slot_addr_d[CBUF_ADDR_W-1:2] + CBUF_ROW_W'(b < int'(slot_addr_d[1:0]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_addr_q <= '0;
      for (int b = 0; b < CBUF_BANKS; b++) begin
        row_q[b] <= '0;
      end
    end else begin
      slot_addr_q <= slot_addr_d;
      row_q       <= row_d;
    end
  end

  always_comb begin
    for (int b = 0; b < CBUF_BANKS; b++) begin
      rd_en_o[b]  = issue && data_beat && !fast;
      rd_row_o[b] = row_q[b];
    end
  end

  // ===========================================================================
  // R pipeline
  // ===========================================================================
  logic    pipe_valid_q;
  r_pipe_t pipe_q;
  r_pipe_t pipe_d;
  logic    r_valid_q;
  axi_r_t  r_q;
  logic    out_free;
  logic    pipe_move;
  logic    fast_move;

  assign out_free  = !r_valid_q || r_ready_i;
  assign pipe_move = pipe_valid_q && out_free;
  assign pipe_ok   = !pipe_valid_q || pipe_move;
  assign fast_ok   = !pipe_valid_q && out_free;
  assign fast_move = fast && issue;

  always_comb begin
    pipe_d          = '0;
    pipe_d.resp     = (beat_resp == RESP_EXOKAY) ? RESP_OKAY : beat_resp;
    pipe_d.has_data = data_beat;
    pipe_d.rotate   = fast ? 2'd0 : slot_addr_q[1:0];
    if (serve.is_local) begin
      pipe_d.id   = serve.local_answer.id;
      pipe_d.last = last_beat;
    end else begin
      pipe_d.id   = rs_info_i.id;
      pipe_d.last = last_beat && rs_info_i.burst_last;
      pipe_d.lane = beat_lane(rs_info_i.lane0, txn_beat, rs_info_i.size, rs_info_i.wrap_mask);
      pipe_d.size = rs_info_i.size;
    end
  end

  // Beat placement. The bank rotation and the lane shift are one byte
  // rotation, and the bytes outside the beat's container are cleared after
  // it. The lead beat arrives already placed, and is picked last because
  // the fast decision settles late.
  logic [DATA_W-1:0] buffer_data;
  logic [DATA_W-1:0] placed_buffer;
  logic [       5:0] buffer_amount;
  logic [STRB_W-1:0] buffer_window;

  always_comb begin
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      buffer_data[s*SLOT_W+:SLOT_W] = rd_data_i[s];
    end
  end

  assign buffer_amount = pipe_q.lane - {pipe_q.rotate, 4'b0000};
  assign buffer_window = pipe_q.has_data ? beat_window(pipe_q.lane, pipe_q.size) : '0;

  always_comb begin
    logic [DATA_W-1:0] rotated;
    rotated = rotate_bytes(buffer_data, buffer_amount);
    for (int b = 0; b < STRB_W; b++) begin
      placed_buffer[b*8+:8] = buffer_window[b] ? rotated[b*8+:8] : 8'h00;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= 1'b0;
      r_valid_q    <= 1'b0;
    end else begin
      if (pipe_ok) begin
        pipe_valid_q <= issue && !fast;
      end
      if (out_free) begin
        r_valid_q <= pipe_valid_q || fast_move;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pipe_ok && issue && !fast) begin
      pipe_q <= pipe_d;
    end
    if (pipe_move || fast_move) begin
      if (fast_move) begin
        r_q <= '{id: pipe_d.id, data: lead_i, resp: pipe_d.resp, last: pipe_d.last};
      end else begin
        r_q <= '{id: pipe_q.id, data: placed_buffer, resp: pipe_q.resp, last: pipe_q.last};
      end
    end
  end

  assign r_valid_o = r_valid_q;
  assign r_o       = r_q;

  // ===========================================================================
  // Events
  // ===========================================================================
  logic r_take;

  assign r_take = r_valid_q && r_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txn_done_o <= 1'b0;
      slverr_o   <= 1'b0;
      decerr_o   <= 1'b0;
    end else begin
      txn_done_o <= r_take && r_q.last;
      slverr_o   <= r_take && r_q.resp == RESP_SLVERR;
      decerr_o   <= r_take && r_q.resp == RESP_DECERR;
    end
  end

  assign busy_o = cur_valid_q || pipe_valid_q || r_valid_q || txn_done_o || slverr_o || decerr_o;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PYL_ASSERT_HANDSHAKE(a_r, r_valid_o, r_ready_i, r_o)
  `PYL_ASSERT(a_read_tag, (serve_valid && !serve.is_local) |-> !rs_info_i.is_write)
  `PYL_ASSERT(a_fast_chunk, fast |-> !new_i.is_local && !new_i.fill)
  `PYL_ASSERT(a_fast_alone, fast_move |-> !pipe_valid_q)
`ifndef SYNTHESIS
  logic entry_in_range;
  assign entry_in_range = 5'(txn_beat) < serve.beat_end
                        && serve.beat_end <= 5'(rs_info_i.axlen) + 5'd1;
  `PYL_ASSERT(a_entry_range, (serve_valid && !serve.is_local) |-> entry_in_range)
`endif
  `PYL_ASSERT(a_last_ends_entry, (issue && !serve.is_local && last_beat) |-> entry_last)
  `PYL_ASSERT(a_local_read_bound,
              (cur_valid_q && cur_q.is_local) |-> beat_q <= cur_q.local_answer.beats_m1)
  `PYL_ASSERT_KNOWN(a_known_ctrl, {r_valid_o, arr_ready_o, busy_o})
  `PYL_COVER(c_stamp_wait, cur_valid_q && !cur_q.is_local && !wait_ok)
  `PYL_COVER(c_fill, issue && fill_beat && !serve.is_local)
  `PYL_COVER(c_fast_r, fast_move)
  `PYL_COVER(c_fast_later_chunk, fast_move && new_i.beat != '0)
  `PYL_COVER(c_give_way, finish && !serve.is_local && !last_beat)

endmodule

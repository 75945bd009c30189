// =============================================================================
// pyl_tb_tl_stream.sv : Slot-stream transport model for one direction
// =============================================================================

module pyl_tb_tl_stream
  import pyl_tl_pkg::*;
  import pyl_tb_tl_pkg::*;
#(
  parameter int unsigned DIR = 0
) (
  input  logic                      clk_i,
  input  logic                      src_rst_ni,
  input  logic                      dst_rst_ni,
  input  logic                      link_up_i,

  input  logic [DATA_W-1:0]         s_tdata_i,
  input  logic [AXIS_KEEP_W-1:0]    s_tkeep_i,
  input  logic [AXIS_TX_USER_W-1:0] s_tuser_i,
  input  logic                      s_tlast_i,
  input  logic                      s_tvalid_i,
  output logic                      s_tready_o,

  output logic [DATA_W-1:0]         m_tdata_o,
  output logic [AXIS_KEEP_W-1:0]    m_tkeep_o,
  output logic [AXIS_RX_USER_W-1:0] m_tuser_o,
  output logic                      m_tlast_o,
  output logic                      m_tvalid_o,
  input  logic                      m_tready_i
);

  typedef struct {
    logic [127:0] data;
    bit           sop;
    bit           eom;
    bit           abort;
    bit           forced;
    bit           brk;
    longint       due;
  } entry_t;

  // ===========================================================================
  // State
  // ===========================================================================
  entry_t      line[$];
  int unsigned in_left;
  bit          in_drop;
  bit          in_cutting;
  int unsigned in_cut_left;
  bit          out_open;
  bit          out_skip;
  bit          abort_due;
  bit          in_seeded;
  bit          out_seeded;
  logic [3:0]  in_type;
  logic [15:0] in_id;
  longint      pushes;
  int unsigned plan[$];
  int unsigned pack_size;
  int unsigned pack_left;

  initial begin
    in_left    = 0;
    in_drop    = 1'b0;
    in_cutting = 1'b0;
    out_open   = 1'b0;
    out_skip   = 1'b0;
    abort_due  = 1'b0;
    m_tvalid_o = 1'b0;
    s_tready_o = 1'b0;
    pushes     = 0;
    pack_size  = 0;
  end

  function automatic void push(logic [127:0] data, bit sop, bit eom, bit abort, bit forced);
    entry_t e;
    e.data   = data;
    e.sop    = sop;
    e.eom    = eom;
    e.abort  = abort;
    e.forced = forced;
    e.brk    = 1'b0;
    e.due    = now() + stream_delay[DIR];
    line.push_back(e);
    pushes++;
  endfunction

  // Beat sizes that put the header of the first whole message of the chosen
  // types at slot stream_align, or as far as the slots ahead of it allow, and
  // then carry that message at four slots a beat
  function automatic void make_plan();
    int head = -1;
    int lead;
    int first;
    int length;
    foreach (line[i]) begin
      if (line[i].abort || line[i].due > now()) return;
      if (line[i].sop && stream_align_types[DIR][line[i].data[7:4]]) begin
        head = i;
        break;
      end
    end
    if (head < 0) return;
    length = int'(line[head].data[3:0]) + 1;
    if (line.size() < head + length || line[head+length-1].due > now()) return;
    lead = stream_align[DIR] < head ? stream_align[DIR] : head;
    for (int left = head - lead; left > 0; left -= 4) plan.push_back(left < 4 ? left : 4);
    first = lead + length < 4 ? lead + length : 4;
    plan.push_back(first);
    for (int left = lead + length - first; left > 0; left -= 4) plan.push_back(left < 4 ? left : 4);
    stream_align[DIR] = -1;
  endfunction

  // The chosen group starts at the head of the line
  function automatic bit at_group_start();
    return stream_group_msgs[DIR] != 0 && line.size() != 0 && line[0].sop && !line[0].abort &&
           stream_group_types[DIR][line[0].data[7:4]];
  endfunction

  // Beats of the group once all its messages are in the line
  function automatic void make_group_plan();
    int unsigned msgs    = 0;
    int unsigned slots   = 0;
    int unsigned planned = 0;
    if (!at_group_start()) return;
    foreach (line[i]) begin
      if (line[i].abort || line[i].due > now()) return;
      slots++;
      if (line[i].eom) msgs++;
      if (msgs == stream_group_msgs[DIR]) break;
    end
    if (msgs < stream_group_msgs[DIR]) return;
    foreach (stream_group_plan[DIR][i]) planned += stream_group_plan[DIR][i];
    if (planned != slots)
      tl_error($sformatf("stream %0d: group of %0d messages holds %0d slots, its plan %0d", DIR, msgs, slots, planned));
    else
      foreach (stream_group_plan[DIR][i]) plan.push_back(stream_group_plan[DIR][i]);
    stream_group_msgs[DIR] = 0;
  endfunction

  // Hold the next beat until it has its drawn size or its wait runs out
  function automatic bit pack_waiting();
    int unsigned ready = 0;
    if (stream_pack_wait[DIR] == 0 || plan.size() != 0) return 1'b0;
    foreach (line[i]) begin
      if (line[i].abort || line[i].due > now() || ready == 4) break;
      ready++;
    end
    if (ready == 0) return 1'b0;
    if (pack_size == 0) begin
      pack_size = $urandom_range(4, 1);
      pack_left = $urandom_range(stream_pack_wait[DIR]);
    end
    if (ready >= pack_size || pack_left == 0) return 1'b0;
    pack_left--;
    return 1'b1;
  endfunction

  // ===========================================================================
  // Input side
  // ===========================================================================
  always @(posedge clk_i or negedge src_rst_ni) begin
    logic [127:0] slot;
    bit           sop;
    bit           eom;
    longint       pushed;
    if (!in_seeded) begin
      seed_process(32 + DIR);
      in_seeded = 1'b1;
    end
    if (!src_rst_ni) begin
      s_tready_o <= 1'b0;

      // The link cuts a message that its source abandons
      if (in_left != 0 && !in_drop && !in_cutting) push('0, 1'b0, 1'b0, 1'b1, 1'b0);
      in_left    = 0;
      in_cutting = 1'b0;
      in_drop    = 1'b0;
    end else begin
      if (s_tvalid_i && s_tready_o) begin
        pushed = pushes;
        for (int s = 0; s < 4; s++) begin
          if (!s_tkeep_i[16*s]) break;
          slot = s_tdata_i[128*s+:128];
          sop  = s_tuser_i[s];
          if (sop) slot = credit_rewrite(DIR, slot);
          if (sop) begin
            in_type    = slot[7:4];
            in_id      = slot[31:16];
            in_left    = slot[3:0] + 1;
            in_cutting = 1'b0;
            if (link_up_i) in_drop = 1'b0;
            if (link_up_i && stream_cut_type[DIR] >= 0 && slot[7:4] == 4'(stream_cut_type[DIR]) && in_left >= 2) begin
              in_cutting  = 1'b1;
              in_cut_left = 1;
              stream_cut_type[DIR] = -1;
              stream_cuts[DIR]++;
            end
            if (link_up_i) note_passed(DIR, slot, in_cutting);
          end
          eom = (in_left == 1);
          if (in_left != 0) in_left--;
          if (!link_up_i) in_drop = 1'b1;
          if (in_drop) continue;
          if (in_cutting) begin
            if (in_cut_left != 0) begin
              push(slot, sop, 1'b0, 1'b0, 1'b0);
              in_cut_left--;
              if (in_cut_left == 0) push('0, 1'b0, 1'b0, 1'b1, 1'b1);
            end
            continue;
          end
          push(slot, sop, eom, 1'b0, 1'b0);

          // A message slipped in behind the chosen one, ahead of the rest of the beat
          if (eom && stream_after_type[DIR] >= 0 && in_type == 4'(stream_after_type[DIR]) &&
              in_id == 16'(stream_after_id[DIR])) begin
            if (stream_after_skip[DIR] != 0) begin
              stream_after_skip[DIR]--;
            end else begin
              note_injected(DIR, stream_after_slots[DIR][0]);
              foreach (stream_after_slots[DIR][i])
                push(stream_after_slots[DIR][i], i == 0, i == stream_after_slots[DIR].size() - 1, 1'b0, 1'b0);
              stream_after_slots[DIR].delete();
              stream_after_type[DIR] = -1;
            end
          end
        end
        if (pushes != pushed) line[line.size()-1].brk = 1'b1;
      end else if (in_left == 0 && link_up_i) begin

        // Injected messages and aborts go between messages
        if (stream_inject[DIR].size() != 0) begin
          automatic int unsigned n = stream_inject[DIR][0][3:0] + 1;
          note_injected(DIR, stream_inject[DIR][0]);
          for (int unsigned i = 0; i < n && stream_inject[DIR].size() != 0; i++)
            push(stream_inject[DIR].pop_front(), i == 0, i == n - 1, 1'b0, 1'b0);
          line[line.size()-1].brk = 1'b1;
        end else if (stream_between_aborts[DIR] != 0) begin
          stream_between_aborts[DIR]--;
          push('0, 1'b0, 1'b0, 1'b1, 1'b1);
        end
      end
      s_tready_o <= $urandom_range(99) < stream_in_ready_pct[DIR];
    end
  end

  // ===========================================================================
  // Output side
  // ===========================================================================
  always @(posedge clk_i or negedge dst_rst_ni) begin
    int unsigned  count;
    int unsigned  limit;
    logic [511:0] data;
    logic [3:0]   marks;
    bit           last;
    bit           planned;
    bit           brk;
    if (!out_seeded) begin
      seed_process(48 + DIR);
      out_seeded = 1'b1;
    end
    if (!dst_rst_ni) begin
      m_tvalid_o <= 1'b0;

      // A reset receiver takes no tail of a message it never saw start
      if (out_open) out_skip = 1'b1;
      out_open  = 1'b0;
      abort_due = 1'b0;
    end else begin

      // Session drop: everything in flight is lost
      if (!link_up_i) begin
        line.delete();
        plan.delete();
        if (out_open) abort_due = 1'b1;
        out_open = 1'b0;
      end

      if (!m_tvalid_o || m_tready_i) begin
        // Skip to the next start after a receiver reset
        while (out_skip && line.size() != 0 && line[0].due <= now() && !line[0].sop) void'(line.pop_front());
        if (out_skip && line.size() != 0 && line[0].sop) out_skip = 1'b0;
        if (plan.size() == 0 && stream_align[DIR] >= 0) make_plan();
        if (plan.size() == 0 && stream_group_msgs[DIR] != 0) make_group_plan();

        if (abort_due) begin
          abort_due  = 1'b0;
          m_tdata_o  <= '0;
          m_tkeep_o  <= '0;
          m_tuser_o  <= 5'b10000;
          m_tlast_o  <= 1'b1;
          m_tvalid_o <= 1'b1;
          stream_aborts_sent[DIR]++;
        end else if (line.size() != 0 && line[0].due <= now() && line[0].abort) begin
          if (out_open || line[0].forced) begin
            m_tdata_o  <= '0;
            m_tkeep_o  <= '0;
            m_tuser_o  <= 5'b10000;
            m_tlast_o  <= 1'b1;
            m_tvalid_o <= 1'b1;
            stream_aborts_sent[DIR]++;
          end else begin
            m_tvalid_o <= 1'b0;
          end
          out_open = 1'b0;
          void'(line.pop_front());
        end else if (stream_align[DIR] >= 0 || at_group_start() || pack_waiting()) begin
          m_tvalid_o <= 1'b0;
        end else if (!out_skip && line.size() != 0 && line[0].due <= now() &&
                     (plan.size() != 0 || $urandom_range(99) < stream_out_valid_pct[DIR])) begin
          planned   = plan.size() != 0;
          limit     = planned ? plan.pop_front() : pack_size != 0 ? pack_size :
                      stream_repack[DIR] ? $urandom_range(4, 1) : 4;
          pack_size = 0;
          count     = 0;
          data      = '0;
          marks     = '0;
          last      = 1'b0;
          while (count < limit && line.size() != 0 && line[0].due <= now() && !line[0].abort &&
                 !(count != 0 && !planned && at_group_start())) begin
            data[128*count+:128] = line[0].data;
            marks[count]         = line[0].sop;
            last                 = line[0].eom;
            out_open             = !line[0].eom;
            brk                  = line[0].brk;
            void'(line.pop_front());
            count++;
            if (brk && stream_beats[DIR] && !planned) break;
          end
          m_tdata_o  <= data;
          m_tkeep_o  <= {{16{count > 3}}, {16{count > 2}}, {16{count > 1}}, {16{count > 0}}};
          m_tuser_o  <= {1'b0, marks};
          m_tlast_o  <= last;
          m_tvalid_o <= 1'b1;
          stream_slots_out[DIR] += count;
        end else begin
          m_tvalid_o <= 1'b0;
        end
      end
    end
  end

endmodule

// Symbol descriptors of one PPDU at a time, in air order. The window offset
// after T0 - N/64 grows by a fixed step per field, 5N/4 before a field with
// CP 1/4 and N + C before a data symbol, so each descriptor is one add away
// from the last, midambles included. MLTF4 waits until the header fields are
// in the context entry, and an aborted PPDU gets no further descriptors. From
// the moment MLTF4 waits until the feeder takes it we put out its window
// start, so that the ingress overflow check can cover it.
module ane_seq_issue
  import ane_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  carrier_t                i_carrier,
    input  ctx_table_t              i_ctx,
    input  logic                    i_start,
    input  logic                    i_start_slot,
    output logic                    o_idle,
    output logic                    o_fresh,
    output logic                    o_held,
    output logic       [SCNT_W-1:0] o_held_cnt,
    output logic       [PPDU_W-1:0] o_ppdu,
    output logic                    o_desc_valid,
    output desc_t                   o_desc,
    input  logic                    i_desc_ready,
    output logic                    o_midamble
);

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_PREP,
    ISSUE_SEND
  } issue_e;

  issue_e state_r;
  issue_e state_nxt;
  logic slot_r;
  logic [PPDU_W-1:0] ppdu_r;
  kind_e kind_r;
  kind_e kind_nxt;
  logic [DSYM_W-1:0] dsym_r;
  logic [DSYM_W-1:0] dsym_nxt;
  logic [MID_IDX_W-1:0] mid_r;
  logic [MID_IDX_W-1:0] mid_nxt;
  logic [OFFSET_W-1:0] offset_r;
  logic [OFFSET_W-1:0] offset_nxt;
  logic [SCNT_W-1:0] base_r;
  logic fresh_r;
  logic held_r;
  desc_t desc_r;

  ctx_t entry;
  logic live;
  logic [OFFSET_W-1:0] n_samples;
  logic [OFFSET_W-1:0] step_n;
  logic [OFFSET_W-1:0] step_cp4;
  logic [OFFSET_W-1:0] step_data;
  logic last_data;
  logic [DSYM_W-1:0] mid_mask;
  logic [2:0] mid_size;
  logic mid_due;
  logic mid_last;
  logic accept;
  logic gate_open;
  logic held;
  logic [SCNT_W-1:0] start_cnt;

  assign entry = i_ctx[slot_r];

  wire unused_bits;

  assign unused_bits = ^{i_carrier.ant_mask, entry.ltf_cnt};
  assign live = entry.valid && (entry.ppdu == ppdu_r) && !entry.aborted;
  assign accept = o_desc_valid && i_desc_ready;
  assign gate_open = (kind_r != KIND_MLTF4) || entry.hdr_ok;
  assign last_data = (kind_r == KIND_DATA) && (NSYM_W'(dsym_r) + 1'b1 == entry.hdr.n_sym);
  assign start_cnt = base_r + SCNT_W'(offset_r);

  // A midamble follows DATA d when d + 1 is a multiple of M, unless d is
  // the last data symbol
  assign mid_mask = ~({DSYM_W{1'b1}} << mid_log2(entry.hdr.mid_period));
  assign mid_due = (entry.hdr.mid_period != MID_NONE) && ((dsym_r & mid_mask) == mid_mask);
  assign mid_size = n_mid(entry.hdr.n_ss_m1);
  assign mid_last = (3'(mid_r) + 3'd1 == mid_size);

  // The feeder's slot is empty while MLTF4 waits at the gate, so the window
  // stays held after the gate opens until the feeder takes the descriptor.
  assign held = (state_r != ISSUE_IDLE) && live && (kind_r == KIND_MLTF4)
      && (held_r || !entry.hdr_ok);

  // Field steps: N, N + N/4, N + C
  assign n_samples = OFFSET_W'(fft_size(i_carrier.bw));
  assign step_n = n_samples;
  assign step_cp4 = n_samples + (n_samples >> 2);
  assign step_data = n_samples + OFFSET_W'(cp_len(entry.hdr.cp, i_carrier.bw));

  always_comb begin
    state_nxt  = state_r;
    kind_nxt   = kind_r;
    dsym_nxt   = dsym_r;
    mid_nxt    = mid_r;
    offset_nxt = offset_r;
    case (state_r)
      ISSUE_IDLE: begin
        if (i_start) begin
          state_nxt  = ISSUE_PREP;
          kind_nxt   = KIND_LTF1;
          dsym_nxt   = '0;
          mid_nxt    = '0;
          offset_nxt = '0;
        end
      end
      ISSUE_PREP: begin
        if (!live) begin
          state_nxt = ISSUE_IDLE;
        end else if (gate_open) begin
          state_nxt = ISSUE_SEND;
        end
      end
      ISSUE_SEND: begin
        if (accept) begin
          state_nxt = ISSUE_PREP;
          case (kind_r)
            KIND_LTF1: begin
              kind_nxt   = KIND_LTF2;
              offset_nxt = offset_r + step_n;
            end
            KIND_MLTF4: begin
              kind_nxt   = KIND_DATA;
              offset_nxt = offset_r + step_data;
            end
            KIND_DATA: begin
              dsym_nxt = dsym_r + 1'b1;
              if (last_data) begin
                state_nxt = ISSUE_IDLE;
              end else if (mid_due) begin
                kind_nxt   = KIND_MID;
                offset_nxt = offset_r + step_cp4;
              end else begin
                offset_nxt = offset_r + step_data;
              end
            end
            KIND_MID: begin
              if (mid_last) begin
                kind_nxt   = KIND_DATA;
                mid_nxt    = '0;
                offset_nxt = offset_r + step_data;
              end else begin
                mid_nxt    = mid_r + 1'b1;
                offset_nxt = offset_r + step_cp4;
              end
            end
            KIND_LTF2, KIND_HDR, KIND_MLTF1, KIND_MLTF2, KIND_MLTF3: begin
              kind_nxt   = kind_e'($bits(kind_e)'(kind_r) + 1'b1);
              offset_nxt = offset_r + step_cp4;
            end
            default: ;
          endcase
        end
      end
      default: state_nxt = ISSUE_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= ISSUE_IDLE;
      kind_r   <= KIND_LTF1;
      dsym_r   <= '0;
      mid_r    <= '0;
      offset_r <= '0;
      slot_r   <= 1'b0;
      ppdu_r   <= '0;
      base_r   <= '0;
      fresh_r  <= 1'b0;
      held_r   <= 1'b0;
    end else begin
      state_r  <= state_nxt;
      kind_r   <= kind_nxt;
      dsym_r   <= dsym_nxt;
      mid_r    <= mid_nxt;
      offset_r <= offset_nxt;
      if (state_r == ISSUE_IDLE && i_start) begin
        slot_r  <= i_start_slot;
        ppdu_r  <= i_ctx[i_start_slot].ppdu;
        base_r  <= i_ctx[i_start_slot].ltf_cnt - SCNT_W'(n_samples >> 6);
        fresh_r <= 1'b1;
      end else if (accept || state_nxt == ISSUE_IDLE) begin
        fresh_r <= 1'b0;
      end
      held_r <= held && !accept;
    end
  end

  // Descriptor register
  always_ff @(posedge i_clk) begin
    if (state_r == ISSUE_PREP) begin
      desc_r.start_cnt <= start_cnt;
      desc_r.cfo <= entry.cfo;
      desc_r.tag.ppdu <= ppdu_r;
      desc_r.tag.kind <= kind_r;
      desc_r.tag.dsym <= (kind_r == KIND_DATA || kind_r == KIND_MID) ? dsym_r : '0;
      desc_r.tag.mid <= (kind_r == KIND_MID) ? mid_r : '0;
      desc_r.tag.last <= last_data;
      desc_r.tag.offset <= offset_r;
    end
  end

  assign o_desc_valid = (state_r == ISSUE_SEND);
  assign o_desc = desc_r;
  assign o_idle = (state_r == ISSUE_IDLE);
  assign o_fresh = fresh_r;
  assign o_held = held;
  assign o_held_cnt = start_cnt;
  assign o_ppdu = ppdu_r;

  // The last MID symbol of a midamble taken
  assign o_midamble = accept && (kind_r == KIND_MID) && mid_last && live;

  // Assertions
`ifndef SYNTHESIS
  logic desc_stalled;

  assign desc_stalled = o_desc_valid && !i_desc_ready;

  a_desc_stable_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && desc_stalled |=> o_desc_valid)
  else $error("ane_seq_issue: descriptor changed before it was taken");

  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && desc_stalled |=> $stable(
      o_desc
  ))
  else $error("ane_seq_issue: descriptor changed before it was taken");

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle)
  else $error("ane_seq_issue: start while busy");

  a_mltf4_gated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_desc_valid && o_desc.tag.kind == KIND_MLTF4) |-> i_ctx[slot_r].hdr_ok)
  else $error("ane_seq_issue: MLTF4 before the header verdict");

  a_fresh_ltf1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fresh |-> (kind_r == KIND_LTF1))
  else $error("ane_seq_issue: first window flagged past LTF1");

  a_held_mltf4 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_held |-> (kind_r == KIND_MLTF4) && !o_fresh)
  else $error("ane_seq_issue: descriptor held other than MLTF4");

  // A MID descriptor of a live PPDU follows the midamble rule of its header
  logic sva_mid_ok;

  assign sva_mid_ok = (entry.hdr.mid_period != MID_NONE) && (o_desc.tag.dsym != '0)
      && ((o_desc.tag.dsym & mid_mask) == '0) && (NSYM_W'(o_desc.tag.dsym) < entry.hdr.n_sym)
      && (3'(o_desc.tag.mid) < mid_size);

  a_mid_in_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_desc_valid && live && o_desc.tag.kind == KIND_MID) |-> sva_mid_ok)
  else $error("ane_seq_issue: MID descriptor outside the midamble rule");

  a_mid_tag_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_desc_valid && o_desc.tag.kind != KIND_MID) |-> (o_desc.tag.mid == '0))
  else $error("ane_seq_issue: MID index on a descriptor of another kind");

`endif

endmodule

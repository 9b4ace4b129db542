// Report side of the sequencer. It keeps the report fields of both context
// entries and of the acquisition register as the unit events arrive, builds
// the record of each PPDU that ends, and queues it in a four-entry FIFO that
// drops a report when full rather than stall.
module ane_seq_report
  import ane_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  carrier_t                     i_carrier,
    input  ctx_table_t                   i_ctx,
    input  logic                         i_found,
    input  logic                         i_acq_valid,
    input  logic       [     PPDU_W-1:0] i_acq_ppdu,
    input  logic       [     SCNT_W-1:0] i_acq_ltf,
    input  logic       [      NCO_W-1:0] i_acq_cfo,
    input  logic                         i_alloc,
    input  logic                         i_rssi_valid,
    input  logic       [     RSSI_W-1:0] i_rssi,
    input  logic                         i_verdict,
    input  logic                         i_verdict_slot,
    input  logic                         i_verdict_crc,
    input  logic                         i_verdict_fields_ok,
    input  logic       [ HDR_INFO_W-1:0] i_verdict_info,
    input  icfo_t                        i_icfo,
    input  sinr_rpt_t                    i_sinr_rpt,
    input  logic                         i_sat_valid,
    input  logic       [     PPDU_W-1:0] i_sat_ppdu,
    input  logic       [SAT_COUNT_W-1:0] i_sat_count,
    input  logic                         i_report,
    input  logic       [     PPDU_W-1:0] i_report_ppdu,
    input  logic                         i_report_acq,
    input  abort_e                       i_report_reason,
    input  logic                         i_midamble,
    input  logic       [     PPDU_W-1:0] i_midamble_ppdu,
    output logic                         o_rpt_tvalid,
    output logic       [      RPT_W-1:0] o_rpt_tdata,
    input  logic                         i_rpt_tready,
    output logic                         o_drop
);

  localparam int unsigned RPT_DEPTH = 4;
  localparam int unsigned MID_COUNT_W = 8;

  // Report fields kept per context entry
  typedef struct packed {
    logic [15:0] rssi_qdb;
    logic [HDR_INFO_W-1:0] hdr_info;
    logic crc_ok;
    logic fields_ok;
    logic signed [1:0] icfo;
    logic [N_SS_MAX-1:0][7:0] snr_qdb;
    logic [15:0] sat_count;
    logic [MID_COUNT_W-1:0] mid_count;
  } slot_info_t;

  function automatic logic ctx_hit(input ctx_table_t ctx, input logic [PPDU_W-1:0] ppdu);
    return ctx[ppdu[0]].valid && (ctx[ppdu[0]].ppdu == ppdu);
  endfunction

  function automatic logic ctx_live(input ctx_table_t ctx, input logic [PPDU_W-1:0] ppdu);
    return ctx[ppdu[0]].valid && (ctx[ppdu[0]].ppdu == ppdu) && !ctx[ppdu[0]].aborted;
  endfunction

  logic [15:0] acq_rssi_qdb_r;
  logic rssi_held_r;
  logic [15:0] rssi_held_qdb_r;
  slot_info_t info_r[2];

  logic rssi_valid;
  logic signed [15:0] rssi_qdb;
  logic [N_SS_MAX-1:0] snr_valid;
  logic signed [15:0] snr_qdb[N_SS_MAX];
  logic [PPDU_W-1:0] snr_ppdu;

  ane_seq_qdb u_rssi_qdb (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rssi_valid),
      .i_value(i_rssi),
      .i_exp  (8'sd0),
      .o_valid(rssi_valid),
      .o_qdb  (rssi_qdb)
  );

  for (genvar s = 0; s < N_SS_MAX; s++) begin : g_snr
    ane_seq_qdb u_snr_qdb (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_sinr_rpt.valid),
        .i_value(32'(i_sinr_rpt.mean_sinr[s].man)),
        .i_exp  (8'(i_sinr_rpt.mean_sinr[s].exp) - 8'sd11),
        .o_valid(snr_valid[s]),
        .o_qdb  (snr_qdb[s])
    );
  end

  ane_delay #(
      .WIDTH(PPDU_W),
      .DELAY(3)
  ) u_snr_ppdu (
      .i_clk(i_clk),
      .i_d  (i_sinr_rpt.ppdu),
      .o_q  (snr_ppdu)
  );

  function automatic logic [15:0] clip_rssi(input logic signed [15:0] qdb);
    return qdb[15] ? '0 : unsigned'(qdb);
  endfunction

  function automatic logic [7:0] clip_snr(input logic signed [15:0] qdb);
    return qdb[15] ? '0 : (qdb > 16'sd255) ? 8'd255 : 8'(unsigned'(qdb));
  endfunction

  // The ingress measures the RSSI at the confirmation, about 30 cycles before
  // the verdict, so we hold the newest value and attach it at the verdict. A
  // verdict without an RSSI since the previous one reads zero.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rssi_held_r <= 1'b0;
      rssi_held_qdb_r <= '0;
      acq_rssi_qdb_r <= '0;
    end else begin
      if (rssi_valid) begin
        rssi_held_qdb_r <= clip_rssi(rssi_qdb);
      end
      if (i_found) begin
        rssi_held_r <= 1'b0;
        if (rssi_valid) begin
          acq_rssi_qdb_r <= clip_rssi(rssi_qdb);
        end else begin
          acq_rssi_qdb_r <= rssi_held_r ? rssi_held_qdb_r : '0;
        end
      end else if (rssi_valid) begin
        rssi_held_r <= 1'b1;
      end
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_info
    localparam logic SLOT = (k == 1);

    logic [16:0] sat_sum;

    assign sat_sum = 17'(info_r[k].sat_count) + 17'(i_sat_count);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        info_r[k] <= '0;
      end else if (i_alloc && i_acq_ppdu[0] == SLOT) begin
        info_r[k] <= '0;
        info_r[k].rssi_qdb <= acq_rssi_qdb_r;
      end else begin
        if (i_verdict && i_verdict_slot == SLOT) begin
          info_r[k].hdr_info <= i_verdict_info;
          info_r[k].crc_ok <= i_verdict_crc;
          info_r[k].fields_ok <= i_verdict_fields_ok;
        end
        if (i_icfo.valid && ctx_live(i_ctx, i_icfo.ppdu) && i_icfo.ppdu[0] == SLOT) begin
          info_r[k].icfo <= i_icfo.shift;
        end
        if (snr_valid[0] && ctx_live(i_ctx, snr_ppdu) && snr_ppdu[0] == SLOT) begin
          for (int unsigned s = 0; s < N_SS_MAX; s++) begin
            info_r[k].snr_qdb[s] <= (2'(s) <= i_ctx[k].hdr.n_ss_m1) ? clip_snr(snr_qdb[s]) : '0;
          end
        end
        if (i_sat_valid && ctx_live(i_ctx, i_sat_ppdu) && i_sat_ppdu[0] == SLOT) begin
          info_r[k].sat_count <= sat_sum[16] ? '1 : sat_sum[15:0];
        end
        if (i_midamble && ctx_live(i_ctx, i_midamble_ppdu) && i_midamble_ppdu[0] == SLOT) begin
          info_r[k].mid_count <= info_r[k].mid_count + 1'b1;
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // Report record
  //--------------------------------------------------------------------------
  report_t rpt;
  logic rpt_valid_r;
  report_t rpt_r;
  logic rpt_ready;
  logic [$clog2(RPT_DEPTH+1)-1:0] rpt_level;
  logic [NCO_W-1:0] icfo_step;
  slot_info_t slot_info;

  assign slot_info = info_r[i_report_ppdu[0]];
  assign icfo_step = NCO_W'(1'b1) << (6'd36 - {2'b00, fft_log2(i_carrier.bw)});

  always_comb begin
    rpt = '0;
    rpt.ppdu = i_report_ppdu;
    rpt.reason = i_report_reason;
    if (i_report_acq) begin
      rpt.flags[2] = 1'b1;
      rpt.rssi_qdb = acq_rssi_qdb_r;
      rpt.cfo = i_acq_cfo;
      rpt.ltf_cnt = i_acq_ltf;
    end else begin
      rpt.flags[0] = slot_info.crc_ok;
      rpt.flags[1] = slot_info.fields_ok;
      rpt.flags[2] = i_report_reason != ABORT_NONE;
      rpt.flags[3] = (slot_info.icfo != '0);
      rpt.hdr_info = slot_info.hdr_info;
      rpt.rssi_qdb = slot_info.rssi_qdb;
      rpt.snr_qdb  = slot_info.snr_qdb;
      case (slot_info.icfo)
        2'sb01:  rpt.cfo = i_ctx[i_report_ppdu[0]].cfo + icfo_step;
        2'sb11:  rpt.cfo = i_ctx[i_report_ppdu[0]].cfo - icfo_step;
        default: rpt.cfo = i_ctx[i_report_ppdu[0]].cfo;
      endcase
      rpt.ltf_cnt   = i_ctx[i_report_ppdu[0]].ltf_cnt;
      rpt.sat_count = slot_info.sat_count;
      rpt.mid_count = slot_info.mid_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rpt_valid_r <= 1'b0;
    end else begin
      rpt_valid_r <= i_report;
    end
  end

  always_ff @(posedge i_clk) begin
    rpt_r <= rpt;
  end

  ane_fifo #(
      .WIDTH(RPT_W),
      .DEPTH(RPT_DEPTH)
  ) u_rpt_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rpt_valid_r),
      .o_ready(rpt_ready),
      .i_data (rpt_r),
      .o_valid(o_rpt_tvalid),
      .i_ready(i_rpt_tready),
      .o_data (o_rpt_tdata),
      .o_level(rpt_level)
  );

  assign o_drop = rpt_valid_r && !rpt_ready;

  wire unused_bits;

  assign unused_bits = ^{snr_valid[N_SS_MAX-1:1], rpt_level, i_carrier.ant_mask};

  // Assertions
`ifndef SYNTHESIS
  logic rpt_stalled;
  logic report_held;
  logic report_live;

  assign rpt_stalled = o_rpt_tvalid && !i_rpt_tready;
  assign report_live = ctx_hit(i_ctx, i_report_ppdu);
  assign report_held = i_report_acq ? (i_acq_valid && i_acq_ppdu == i_report_ppdu) : report_live;

  a_rpt_stable_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && rpt_stalled |=> o_rpt_tvalid)
  else $error("ane_seq_report: report changed under backpressure");

  a_rpt_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && rpt_stalled |=> $stable(
      o_rpt_tdata
  ))
  else $error("ane_seq_report: report changed under backpressure");

  a_rssi_before_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_found |-> rssi_held_r || rssi_valid)
  else $error("ane_seq_report: verdict without an RSSI");

  a_report_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_report |-> report_held)
  else $error("ane_seq_report: report for a PPDU that is not held");
`endif

endmodule

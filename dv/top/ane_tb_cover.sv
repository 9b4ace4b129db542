// Cover points of the top-level tests, sampled at the ports of the block
//
// The ports carry the testbench's signal names, so that the testbench
// connects them with .* in one line.
module ane_tb_cover
  import ane_pkg::*;
  import ane_tb_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic llr_tvalid,
  input logic llr_tready,
  input logic [LLR_USER_W-1:0] llr_tuser,
  input logic llr_tlast,
  input logic hdr_req_tvalid,
  input logic hdr_req_tready,
  input logic hdr_req_tlast,
  input logic [PPDU_W-1:0] hdr_req_tuser,
  input logic rpt_tvalid,
  input logic rpt_tready,
  input logic [RPT_W-1:0] rpt_tdata,
  input logic psel,
  input logic penable,
  input logic pwrite,
  input logic [APB_AW-1:0] paddr,
  input logic [APB_DW-1:0] pwdata,
  input logic [APB_DW-1:0] prdata,
  input logic pready
);

  localparam logic [11:0] ADDR_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_COMMIT = 12'h014;
  localparam logic [11:0] ADDR_CARRIER = 12'h018;
  localparam logic [11:0] ADDR_CARRIER_LIVE = 12'h01C;
  localparam logic [11:0] ADDR_CNT_RPT_DROP = 12'h0A0;
  localparam int unsigned STATUS_COMMIT_PENDING = 1;

  // Sampled values
  int mode_bw;
  int mode_cp;
  int mode_streams;
  int mode_modulation;
  int end_reason;
  bit end_abort_beat;
  bit end_beats;
  int stall_cycles;
  int stall_kind;
  int pause_cycles;
  int request_bank;
  bit other_open;
  int commit_bw;
  bit commit_busy;
  bit commit_pending;
  int live_change;
  int side_event;

  // Stall positions on the soft-bit stream
  localparam int STALL_FIRST = 0;
  localparam int STALL_MIDDLE = 1;
  localparam int STALL_LAST = 2;
  localparam int STALL_ABORT = 3;

  // Events on the other streams
  localparam int SIDE_HDR_REQ_STALL = 0;
  localparam int SIDE_RPT_STALL = 1;
  localparam int SIDE_RPT_DROP = 2;

  // Modes of the PPDUs received, from the case table
  covergroup cg_mode;
    cp_bw: coverpoint mode_bw {
      bins bw_80 = {BW_80};
      bins bw_160 = {BW_160};
      bins bw_320 = {BW_320};
    }
    cp_cp: coverpoint mode_cp {
      bins cp_1_16 = {CP_1_16};
      bins cp_1_8 = {CP_1_8};
      bins cp_1_4 = {CP_1_4};
    }
    cp_streams: coverpoint mode_streams {
      bins streams_1 = {1};
      bins streams_2 = {2};
      bins streams_3 = {3};
      bins streams_4 = {4};
    }
    cp_modulation: coverpoint mode_modulation {
      bins bpsk = {MOD_BPSK};
      bins qpsk = {MOD_QPSK};
      bins qam16 = {MOD_QAM16};
      bins qam64 = {MOD_QAM64};
      bins qam256 = {MOD_QAM256};
      bins qam1024 = {MOD_QAM1024};
      bins qam4096 = {MOD_QAM4096};
    }
    x_bw_cp: cross cp_bw, cp_cp;
    x_bw_streams: cross cp_bw, cp_streams;
    x_bw_modulation: cross cp_bw, cp_modulation;
    x_streams_modulation: cross cp_streams, cp_modulation;
    x_mode: cross cp_bw, cp_cp, cp_streams, cp_modulation;
  endgroup

  // End of every PPDU, from its report
  covergroup cg_end;
    cp_reason: coverpoint end_reason {
      bins received = {0};
      bins crc_failed = {1};
      bins header_range = {2};
      bins header_timeout = {3};
      bins overflow = {4};
      bins signal_lost = {5};
    }
    cp_beats: coverpoint end_beats {
      bins none = {0};
      bins some = {1};
    }
    cp_abort_beat: coverpoint end_abort_beat {
      bins absent = {0};
      bins sent = {1};
    }
    x_reason_beats: cross cp_reason, cp_beats;
  endgroup

  // Decoder backpressure and pauses of the soft-bit stream within a PPDU
  covergroup cg_stream;
    cp_stall: coverpoint stall_cycles {
      bins one = {1};
      bins short_stall = {[2:15]};
      bins medium_stall = {[16:255]};
      bins long_stall = {[256:$]};
    }
    cp_stall_at: coverpoint stall_kind {
      bins first_beat = {STALL_FIRST};
      bins middle = {STALL_MIDDLE};
      bins last_beat = {STALL_LAST};
      bins abort_beat = {STALL_ABORT};
    }
    x_stall: cross cp_stall, cp_stall_at;
  endgroup

  covergroup cg_pause;
    cp_pause: coverpoint pause_cycles {
      bins one = {1};
      bins short_pause = {[2:15]};
      bins medium_pause = {[16:255]};
      bins long_pause = {[256:$]};
    }
  endgroup

  covergroup cg_side;
    cp_event: coverpoint side_event {
      bins hdr_req_stall = {SIDE_HDR_REQ_STALL};
      bins rpt_stall = {SIDE_RPT_STALL};
      bins rpt_drop = {SIDE_RPT_DROP};
    }
  endgroup

  // Weight banks alternate per PPDU number. At each header request we note
  // whether the PPDU in the other bank is still delivering soft bits.
  covergroup cg_bank;
    cp_bank: coverpoint request_bank {
      bins bank_0 = {0};
      bins bank_1 = {1};
    }
    cp_other: coverpoint other_open {
      bins other_idle = {0};
      bins other_busy = {1};
    }
    x_bank: cross cp_bank, cp_other;
  endgroup

  // Carrier commits
  covergroup cg_commit;
    cp_bw: coverpoint commit_bw {
      bins bw_80 = {BW_80};
      bins bw_160 = {BW_160};
      bins bw_320 = {BW_320};
    }
    cp_busy: coverpoint commit_busy {
      bins idle = {0};
      bins busy = {1};
    }
    x_bw_busy: cross cp_bw, cp_busy;
  endgroup

  covergroup cg_commit_state;
    cp_pending: coverpoint commit_pending {
      bins taken = {0};
      bins pending = {1};
    }
  endgroup

  // Change of the live bandwidth, as 4 * old + new
  covergroup cg_live;
    cp_change: coverpoint live_change {
      bins bw_80_to_160 = {4 * BW_80 + BW_160};
      bins bw_80_to_320 = {4 * BW_80 + BW_320};
      bins bw_160_to_80 = {4 * BW_160 + BW_80};
      bins bw_160_to_320 = {4 * BW_160 + BW_320};
      bins bw_320_to_80 = {4 * BW_320 + BW_80};
      bins bw_320_to_160 = {4 * BW_320 + BW_160};
    }
  endgroup

  cg_mode mode_cover = new;
  cg_end end_cover = new;
  cg_stream stream_cover = new;
  cg_pause pause_cover = new;
  cg_side side_cover = new;
  cg_bank bank_cover = new;
  cg_commit commit_cover = new;
  cg_commit_state commit_state_cover = new;
  cg_live live_cover = new;

  // PPDU numbers requested and not yet ended, and those with beats sent
  bit open_ppdu[int];
  bit beats_sent[int];
  bit abort_sent[int];
  bit request_started;
  bit hdr_req_stall;
  bit rpt_stall;
  bit in_stall;
  bit in_pause;
  bit llr_open;
  int stall_at;
  int carrier_bw;
  int live_bw;

  llr_user_t user;
  report_t report;

  assign user = llr_user_t'(llr_tuser);
  assign report = report_t'(rpt_tdata);

  function automatic void end_ppdu(int ppdu);
    if (open_ppdu.exists(ppdu)) open_ppdu.delete(ppdu);
  endfunction

  function automatic bit other_ppdu_open(int ppdu);
    foreach (open_ppdu[other]) if (other != ppdu) return 1'b1;
    return 1'b0;
  endfunction

  // Soft-bit stream
  always @(posedge clk) begin
    if (!rst_n) begin
      open_ppdu.delete();
      beats_sent.delete();
      abort_sent.delete();
      request_started = 1'b0;
      hdr_req_stall = 1'b0;
      rpt_stall = 1'b0;
      in_stall = 1'b0;
      in_pause = 1'b0;
      llr_open = 1'b0;
      stall_cycles = 0;
      pause_cycles = 0;
    end else begin
      if (llr_tvalid && !llr_tready) begin
        if (!in_stall) begin
          stall_cycles = 0;
          if (user.abort) stall_at = STALL_ABORT;
          else if (llr_tlast) stall_at = STALL_LAST;
          else if (user.first_sym && user.first_beat && user.stream == 2'd0) stall_at = STALL_FIRST;
          else stall_at = STALL_MIDDLE;
        end
        in_stall = 1'b1;
        stall_cycles++;
      end else if (in_stall) begin
        stall_kind = stall_at;
        stream_cover.sample();
        in_stall = 1'b0;
      end

      if (llr_open && !llr_tvalid && llr_tready) begin
        in_pause = 1'b1;
        pause_cycles++;
      end else if (in_pause) begin
        pause_cover.sample();
        in_pause = 1'b0;
        pause_cycles = 0;
      end

      if (llr_tvalid && llr_tready) begin
        llr_open = !llr_tlast;
        if (user.abort) abort_sent[int'(user.ppdu)] = 1'b1;
        else beats_sent[int'(user.ppdu)] = 1'b1;
        if (llr_tlast) end_ppdu(int'(user.ppdu));
      end

      // Header requests and the bank of each
      if (hdr_req_tvalid && !hdr_req_tready && !hdr_req_stall) begin
        side_event = SIDE_HDR_REQ_STALL;
        side_cover.sample();
      end
      if (hdr_req_tvalid && hdr_req_tready && !request_started) begin
        request_bank = int'(hdr_req_tuser[0]);
        other_open = other_ppdu_open(int'(hdr_req_tuser));
        bank_cover.sample();
        open_ppdu[int'(hdr_req_tuser)] = 1'b1;
      end
      if (hdr_req_tvalid && hdr_req_tready) request_started = !hdr_req_tlast;
      hdr_req_stall = hdr_req_tvalid && !hdr_req_tready;

      // Reports
      if (rpt_tvalid && !rpt_tready && !rpt_stall) begin
        side_event = SIDE_RPT_STALL;
        side_cover.sample();
      end
      if (rpt_tvalid && rpt_tready) begin
        end_reason = int'(report.reason);
        end_beats = beats_sent.exists(int'(report.ppdu));
        end_abort_beat = abort_sent.exists(int'(report.ppdu));
        end_cover.sample();
        if (report.reason == ABORT_NONE && ppdu_table.size() > 0) begin
          ppdu_exp_t sent;
          sent = ppdu_table[case_index(int'(report.ppdu))];
          mode_bw = sent.bw;
          mode_cp = sent.cp;
          mode_streams = sent.n_ss;
          mode_modulation = sent.modulation;
          mode_cover.sample();
        end
        end_ppdu(int'(report.ppdu));
        beats_sent.delete(int'(report.ppdu));
        abort_sent.delete(int'(report.ppdu));
      end
      rpt_stall = rpt_tvalid && !rpt_tready;
    end
  end

  // Register accesses: commits and the report drop counter
  always @(posedge clk) begin
    if (!rst_n) begin
      carrier_bw = BW_80;
      live_bw = -1;
    end else if (psel && penable && pready) begin
      if (pwrite && paddr == ADDR_CARRIER) carrier_bw = int'(pwdata[1:0]);
      if (pwrite && paddr == ADDR_COMMIT && pwdata[0]) begin
        commit_bw = carrier_bw;
        commit_busy = open_ppdu.num() > 0 || llr_open;
        commit_cover.sample();
      end
      if (!pwrite && paddr == ADDR_COMMIT) begin
        commit_pending = prdata[0];
        commit_state_cover.sample();
      end
      if (!pwrite && paddr == ADDR_STATUS && prdata[STATUS_COMMIT_PENDING]) begin
        commit_pending = 1'b1;
        commit_state_cover.sample();
      end
      if (!pwrite && paddr == ADDR_CARRIER_LIVE) begin
        if (live_bw >= 0 && live_bw != int'(prdata[1:0])) begin
          live_change = 4 * live_bw + int'(prdata[1:0]);
          live_cover.sample();
        end
        live_bw = int'(prdata[1:0]);
      end
      if (!pwrite && paddr == ADDR_CNT_RPT_DROP && prdata != '0) begin
        side_event = SIDE_RPT_DROP;
        side_cover.sample();
      end
    end
  end

endmodule

// Header decoder model: despreads the HDR soft bits, checks the CRC and answers late
module ane_tb_hdr_decoder
  import ane_pkg::*;
  import ane_tb_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_req_tvalid,
  input  logic [BEAT_W-1:0] i_req_tdata,
  input  logic [BEAT_LLRS-1:0] i_req_tkeep,
  input  logic i_req_tlast,
  input  logic [PPDU_W-1:0] i_req_tuser,
  output logic o_req_tready,
  output logic o_rsp_valid,
  output logic [PPDU_W-1:0] o_rsp_ppdu,
  output logic o_rsp_crc_ok,
  output logic [HDR_INFO_W-1:0] o_rsp_info,
  input  logic i_rsp_ready
);

  typedef struct packed {
    longint due;
    bit [PPDU_W-1:0] ppdu;
    bit crc_ok;
    bit [HDR_INFO_W-1:0] info;
    bit late;
  } response_t;

  int latency;
  int ready_percent;
  int timeout;
  longint cycle;
  response_t pending[$];

  // Request being collected
  bit active;
  bit [PPDU_W-1:0] request_ppdu;
  int beats;
  int soft_count;
  int soft_bits[SOFT_MAX];
  int requests;

  // Cycle of each case PPDU's last request beat in the first pass
  longint request_end[int];

  initial begin
    if (!$value$plusargs("HDR_LATENCY=%d", latency)) latency = 300;
    if (!$value$plusargs("HDR_READY_PCT=%d", ready_percent)) ready_percent = 100;
    if (!$value$plusargs("HDR_TIMEOUT=%d", timeout)) timeout = 1440;
    o_req_tready = 1'b0;
    o_rsp_valid = 1'b0;
    o_rsp_ppdu = '0;
    o_rsp_crc_ok = 1'b0;
    o_rsp_info = '0;
    cycle = 0;
  end

  // Undo the whitening, add each header bit's repeats and check the CRC
  function automatic void decode_request();
    int index;
    int total_bits;
    int sum[HDR_BITS];
    bit [HDR_BITS-1:0] hdr;
    soft_vec_t sign;
    soft_vec_t zero;
    bit crc_ok;
    int answer_latency;
    response_t response;

    index = case_index(int'(request_ppdu));
    total_bits = int'(n_data_tones(ppdu_bw(index)));
    check(beats == beats_per_symbol(total_bits),
          $sformatf("header request of PPDU %0d: %0d beats, expected %0d", request_ppdu, beats,
                    beats_per_symbol(total_bits)));
    check(soft_count == total_bits,
          $sformatf("header request of PPDU %0d: %0d soft bits, expected %0d", request_ppdu,
                    soft_count, total_bits));

    for (int j = 0; j < HDR_BITS; j++) sum[j] = 0;
    sign = '0;
    zero = '0;
    for (int t = 0; t < soft_count; t++) begin
      sign[t] = soft_bits[t] < 0;
      zero[t] = soft_bits[t] == 0;
      sum[t % HDR_BITS] += s7_bit(t) ? -soft_bits[t] : soft_bits[t];
    end
    for (int j = 0; j < HDR_BITS; j++) hdr[j] = sum[j] < 0;
    crc_ok = header_crc_ok(hdr);

    if (index < ppdu_table.size()) begin
      check(hdr == ppdu_table[index].hdr,
            $sformatf("header of PPDU %0d decoded as %h, sent %h", request_ppdu, hdr,
                      ppdu_table[index].hdr));
      compare_soft(index, int'(KIND_HDR), 0, 0, sign, zero, soft_count);
    end

    requests++;
    if (case_pass(int'(request_ppdu)) == 0) request_end[index] = cycle;

    // A case's latency counts from the cycle of the last beat to the first
    // cycle of the answer, which the answer selection below reaches one
    // cycle after its due cycle
    answer_latency = latency;
    if (index < ppdu_table.size() && ppdu_table[index].hdr_latency > HDR_LATENCY_DEFAULT)
      answer_latency = ppdu_table[index].hdr_latency - 1;
    else if (index < ppdu_table.size() && ppdu_table[index].hdr_latency != HDR_LATENCY_DEFAULT)
      answer_latency = ppdu_table[index].hdr_latency;
    if (answer_latency == HDR_NO_ANSWER) begin
      $display("header request of PPDU %0d left unanswered, cycle %0d", request_ppdu, cycle);
      return;
    end
    response.due = cycle + longint'(answer_latency);
    response.ppdu = request_ppdu;
    response.crc_ok = crc_ok;
    response.info = hdr[HDR_INFO_W-1:0];
    response.late = answer_latency > summary_int($sformatf("hdr_timeout_%0d", index), timeout);
    pending.push_back(response);
  endfunction

  // Request beats
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    o_req_tready <= i_rst_n && ($urandom_range(99) < ready_percent);
    if (!i_rst_n) begin
      active = 1'b0;
      pending.delete();
    end else if (i_req_tvalid && o_req_tready) begin
      if (!active) begin
        foreach (pending[i])
          check(pending[i].late || latency > timeout,
                $sformatf("header request of PPDU %0d while PPDU %0d is outstanding",
                          i_req_tuser, pending[i].ppdu));
        active = 1'b1;
        request_ppdu = i_req_tuser;
        if (ppdu_table.size() != 0) place_ppdu(int'(i_req_tuser));
        beats = 0;
        soft_count = 0;
      end
      check(i_req_tuser == request_ppdu,
            $sformatf("header request TUSER changed from %0d to %0d", request_ppdu, i_req_tuser));
      for (int j = 0; j < BEAT_LLRS; j++) begin
        if (i_req_tkeep[j]) begin
          if (soft_count < SOFT_MAX) soft_bits[soft_count] = int'($signed(i_req_tdata[8*j+:8]));
          soft_count++;
        end
      end
      if (!i_req_tlast)
        check(&i_req_tkeep, $sformatf("header request of PPDU %0d: partial TKEEP %h before TLAST",
                                      request_ppdu, i_req_tkeep));
      beats++;
      if (i_req_tlast) begin
        active = 1'b0;
        decode_request();
      end
    end
    answer();
  end

  // Responses, the earliest due first, chosen after the request beat of the
  // same cycle so that an answer due at once leaves in the next cycle. A late
  // answer is one that the block must drop as stale, so it is counted here and
  // not kept for the report check.
  int next;

  task automatic answer();
    if (!i_rst_n) begin
      o_rsp_valid <= 1'b0;
    end else begin
      if (o_rsp_valid && i_rsp_ready) begin
        if (pending[next].late) begin
          stale_answers++;
          $display("late header answer for PPDU %0d handed over, cycle %0d, %0d answers due",
                   o_rsp_ppdu, cycle, pending.size() - 1);
        end else begin
          hdr_answers[int'(o_rsp_ppdu)] = '{crc_ok: o_rsp_crc_ok, info: o_rsp_info};
        end
        pending.delete(next);
      end

      next = -1;
      foreach (pending[i])
        if (pending[i].due <= cycle && (next < 0 || pending[i].due < pending[next].due)) next = i;
      if (next >= 0) begin
        o_rsp_valid <= 1'b1;
        o_rsp_ppdu <= pending[next].ppdu;
        o_rsp_crc_ok <= pending[next].crc_ok;
        o_rsp_info <= pending[next].info;
      end else begin
        o_rsp_valid <= 1'b0;
      end
    end
  endtask

endmodule

// Front-end model: plays samples.hex, one line per clock cycle
module ane_tb_frontend
  import ane_pkg::*;
  import ane_tb_pkg::*;
#(
  parameter int unsigned DATA_W = N_ANT * 2 * SAMPLE_W
) (
  input  logic i_clk,
  input  logic i_rst_n,
  output logic o_tvalid,
  output logic [DATA_W-1:0] o_tdata,
  input  logic i_tready,
  output longint o_sample_count,
  output bit o_done
);

  int fd;
  int pass;
  bit primed;
  logic [DATA_W:0] line;

  function automatic bit next_line(output logic [DATA_W:0] word);
    if ($fscanf(fd, "%h", word) == 1) return 1;
    $fclose(fd);
    fd = 0;
    return 0;
  endfunction

  function automatic void open_file();
    if (fd != 0) $fclose(fd);
    fd = $fopen(case_file(case_dir, "samples.hex"), "r");
    if (fd == 0) $fatal(1, "cannot open the samples of %s", case_dir);
  endfunction

  initial begin
    o_tvalid = 1'b0;
    o_tdata = '0;
    o_sample_count = 0;
    o_done = 1'b0;
    fd = 0;
    primed = 1'b0;
  end

  // Leading idle lines are skipped after every reset so that the first cycle
  // after reset carries a sample. Sample counts are unchanged by this. That
  // first sample is held while o_s_tready is still low in that one cycle.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (!primed && case_dir != "") begin
        open_file();
        pass = 0;
        o_done <= 1'b0;
        o_sample_count <= 0;
        samples_played = 0;
        do begin
          if (!next_line(line)) $fatal(1, "no sample in %s", case_dir);
        end while (!line[DATA_W]);
        primed = 1'b1;
      end
      o_tvalid <= primed & line[DATA_W];
      o_tdata <= line[DATA_W-1:0];
    end else if (primed && o_tvalid && i_tready !== 1'b1) begin
      primed = 1'b0;
    end else begin
      primed = 1'b0;
      if (o_tvalid) begin
        check(i_tready === 1'b1, $sformatf("sample %0d dropped, o_s_tready low", o_sample_count));
        o_sample_count <= o_sample_count + 1;
        samples_played = o_sample_count + 1;
      end

      if (o_done || fd == 0) begin
        o_tvalid <= 1'b0;
      end else if (next_line(line)) begin
        o_tvalid <= line[DATA_W];
        o_tdata <= line[DATA_W-1:0];
      end else begin
        if (pass == 0) samples_per_pass = o_sample_count + longint'(o_tvalid);
        pass++;
        if (pass < play_repeat) begin
          open_file();
          void'(next_line(line));
          o_tvalid <= line[DATA_W];
          o_tdata <= line[DATA_W-1:0];
        end else begin
          o_done <= 1'b1;
          o_tvalid <= 1'b0;
          o_tdata <= '0;
        end
      end
    end
  end

endmodule

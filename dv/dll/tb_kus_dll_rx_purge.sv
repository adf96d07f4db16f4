// DLLP intake purge testbench
module tb_kus_dll_rx_purge
  import kus_pkg::*;
  import kus_crc_pkg::*;
#(
    parameter int WIDTH = 4
);

  localparam int DWS = WIDTH * SEG_DWS;
  localparam int LEVELS = $clog2(DWS);
  localparam int CNT_W = $clog2(DWS / 2 + 1);

  // Cycles from a beat on i_rx to its results, and the purge delays swept past them
  localparam int LAT_DLLP = LEVELS + 5;
  localparam int DELAY_MAX = LAT_DLLP + 2;

  // TLPs outstanding before the purge, and the sequence number the partner acknowledges
  localparam seq_t NTS_BEFORE = 12'd10;
  localparam seq_t ACK_SEQ = 12'd5;

  // UpdateFC-P of 20 headers and 200 data credits
  localparam logic [31:0] UPDATE_FC = {2'b10, 2'b00, 4'd0, 2'b00, 8'd20, 2'b00, 12'd200};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic purge = 1'b0;
  rx_dw_t [DWS-1:0] rx;
  seq_t nts;

  logic acknak_valid;
  logic acknak_nak;
  seq_t acknak_seq;
  logic [CNT_W-1:0] oor_count;
  logic oor_nak;
  seq_t oor_seq;
  logic [FC_KINDS-1:0][NUM_CLS-1:0] fc_valid;
  dllp_t [FC_KINDS-1:0][NUM_CLS-1:0] fc;
  logic feature_valid;
  dllp_t feature;
  logic [PM_KINDS-1:0] pm_valid;
  logic [CNT_W-1:0] bad_count;

  // Flushed in the purge cycle only, the last cycle in which kus_dll_rx flushes the intake at
  // DL_Down
  kus_dll_rx_dllp #(
      .WIDTH(WIDTH)
  ) u_dllp (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_lanes        (3'(WIDTH)),
      .i_flush        (purge),
      .i_purge        (purge),
      .i_acknak_enable(1'b1),
      .i_beat_live    (1'b1),
      .i_rx           (rx),
      .i_nts          (nts),
      .o_acknak_valid (acknak_valid),
      .o_acknak_nak   (acknak_nak),
      .o_acknak_seq   (acknak_seq),
      .o_oor_count    (oor_count),
      .o_oor_nak      (oor_nak),
      .o_oor_seq      (oor_seq),
      .o_fc_valid     (fc_valid),
      .o_fc           (fc),
      .o_feature_valid(feature_valid),
      .o_feature      (feature),
      .o_pm_valid     (pm_valid),
      .o_bad_count    (bad_count),
      .o_beat_init    (),
      .o_beat_open    (),
      .o_fc_live      ()
  );

  always #1 clk = ~clk;

  int errors = 0;
  int acks_before = 0;
  int fcs_before = 0;

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("ERROR: %s", text);
  endfunction

  function automatic dllp_t be_dllp(logic [31:0] word);
    return {word[7:0], word[15:8], word[23:16], word[31:24]};
  endfunction

  // Put a DLLP and its CRC DW on the stream
  function automatic void push_dllp(ref rx_dw_t stream[$], input logic [31:0] word);
    rx_dw_t dw;
    dllp_t content;
    content = be_dllp(word);
    dw = '0;
    dw.valid = 1'b1;
    dw.dllp = 1'b1;
    dw.data = content;
    stream.push_back(dw);
    dw = '0;
    dw.valid = 1'b1;
    dw.eop = 1'b1;
    dw.data = {16'h0000, dllp_crc(content)};
    stream.push_back(dw);
  endfunction

  // One run: an in-range Ack at DW start and an UpdateFC in the same beat, the purge delay cycles
  // after the beat
  task automatic run(int start, int delay);
    rx_dw_t stream[$];
    int purge_cycle;
    int seen_acks;
    int seen_fcs;

    rx = '0;
    nts = NTS_BEFORE;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Keep the UpdateFC in the Ack's beat, ahead of the Ack where there is room
    if (start >= 2) begin
      for (int pos = 0; pos < start - 2; pos++) stream.push_back('0);
      push_dllp(stream, UPDATE_FC);
      push_dllp(stream, {DLLP_ACK, 12'd0, ACK_SEQ});
    end else begin
      for (int pos = 0; pos < start; pos++) stream.push_back('0);
      push_dllp(stream, {DLLP_ACK, 12'd0, ACK_SEQ});
      push_dllp(stream, UPDATE_FC);
    end

    // Drive the beats, with the Ack's beat on i_rx in cycle 0
    purge_cycle = delay;
    seen_acks = 0;
    seen_fcs = 0;
    for (int cycle = 0; cycle <= DELAY_MAX + LAT_DLLP + 4; cycle++) begin
      for (int pos = 0; pos < DWS; pos++) begin
        rx[pos] = (stream.size() > 0) ? stream.pop_front() : rx_dw_t'('0);
      end
      purge = cycle == purge_cycle;
      @(negedge clk);

      // Restart NEXT_TRANSMIT_SEQ from 0 after the purge, as the transmitter does
      if (cycle == purge_cycle) nts = '0;

      // Results of the cycle that follows the edge
      if (oor_count != '0) begin
        error($sformatf("start %0d delay %0d: %0d out-of-range Acks %0d cycles after the beat",
                        start, delay, oor_count, cycle + 1));
      end
      if (acknak_valid) begin
        seen_acks++;
        if (acknak_seq != ACK_SEQ || acknak_nak) begin
          error($sformatf("start %0d delay %0d: Ack result %0d nak %0b, expected %0d", start,
                          delay, acknak_seq, acknak_nak, ACK_SEQ));
        end
      end
      if (fc_valid != '0) seen_fcs++;
      if (cycle >= purge_cycle &&
          (acknak_valid || fc_valid != '0 || feature_valid || pm_valid != '0 || bad_count != '0)) begin
        error($sformatf("start %0d delay %0d: a DLLP from before the purge left %0d cycles after it",
                        start, delay, cycle + 1 - purge_cycle));
      end
    end
    purge = 1'b0;
    if (seen_acks > 1) error($sformatf("start %0d delay %0d: %0d Ack results", start, delay,
                                       seen_acks));
    if (delay == DELAY_MAX) begin
      acks_before += seen_acks;
      fcs_before += seen_fcs;
    end
  endtask

  initial begin
    rx  = '0;
    nts = '0;
    $display("purge sweep: %0d DW per beat, Ack start at every DW, purge 0 to %0d cycles after",
             DWS, DELAY_MAX);
    for (int delay = 0; delay <= DELAY_MAX; delay++) begin
      for (int start = 0; start < DWS; start++) begin
        run(start, delay);
      end
      $display("purge %0d cycles after the Ack: %0d errors so far", delay, errors);
    end

    // With the purge past the pipeline every Ack and UpdateFC must have been delivered
    $display("%0d Acks and %0d UpdateFCs delivered ahead of the latest purge, of %0d", acks_before,
             fcs_before, DWS);
    if (acks_before != DWS || fcs_before != DWS) error("a DLLP was lost with no purge near it");
    if (errors == 0) $display("TEST PASSED purge");
    else $display("TEST FAILED purge: %0d errors", errors);
    $finish;
  end

endmodule

module tb_kus_dll_rx_purge_w1;
  tb_kus_dll_rx_purge #(.WIDTH(1)) u_tb ();
endmodule

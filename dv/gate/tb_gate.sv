// Gate-level reset testbench

`timescale 1ps / 1ps

module tb_gate;
  import vt_pkg::*;

  localparam int Period = 2084;
  localparam int ResetTicks = 16;
  localparam int SettleTicks = 8;
  localparam int CheckTicks = 400;

  // Run the calorimeter clock at 125 MHz, with its edges kept clear of those of clk
  localparam int CalPeriod = 8000;
  localparam int CalPhase = 333;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b1;
  logic [NumTrkLines-1:0] trk = '0;
  logic [   NumTiles-1:0] acd_lo = '0;
  logic [   NumTiles-1:0] acd_hi = '0;
  logic [     NumExt-1:0] ext = '0;
  logic                   pps = 1'b0;
  logic [    NumBusy-1:0] fe_busy = '0;
  logic                   trig_accept;
  logic [  NumTowers-1:0] tower_read;
  logic [  BeatWidth-1:0] acc_tdata;
  logic                   acc_tvalid;
  logic                   acc_tlast;
  logic [  BeatWidth-1:0] rec_tdata;
  logic                   rec_tvalid;
  logic                   rec_tlast;
  logic                   pready;
  logic [           31:0] prdata;
  logic                   pslverr;
  logic                   irq;
  logic                   spw_d_out;
  logic                   spw_s_out;
  logic                   cal_clk = 1'b0;
  logic                   cal_rst_n = 1'b1;
  cal_sum_t               cal_sum = '0;
  logic                   cal_par = 1'b1;
  logic                   cal_valid = 1'b0;
  logic                   cal_run = 1'b0;
  int                     cal_samples = 0;

  vt_top dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .trk_i        (trk),
      .acd_lo_i     (acd_lo),
      .acd_hi_i     (acd_hi),
      .ext_i        (ext),
      .pps_i        (pps),
      .fe_busy_i    (fe_busy),
      .trig_accept_o(trig_accept),
      .tower_read_o (tower_read),
      .acc_tdata_o  (acc_tdata),
      .acc_tvalid_o (acc_tvalid),
      .acc_tready_i (1'b1),
      .acc_tlast_o  (acc_tlast),
      .rec_tdata_o  (rec_tdata),
      .rec_tvalid_o (rec_tvalid),
      .rec_tready_i (1'b1),
      .rec_tlast_o  (rec_tlast),
      .paddr_i      (16'h0000),
      .psel_i       (1'b0),
      .penable_i    (1'b0),
      .pwrite_i     (1'b0),
      .pwdata_i     (32'h0),
      .pstrb_i      (4'h0),
      .pprot_i      (3'h0),
      .pready_o     (pready),
      .prdata_o     (prdata),
      .pslverr_o    (pslverr),
      .irq_o        (irq),
      .cal_clk_i    (cal_clk),
      .cal_rst_ni   (cal_rst_n),
      .cal_sum_i    (cal_sum),
      .cal_par_i    (cal_par),
      .cal_valid_i  (cal_valid),
      .spw_d_o      (spw_d_out),
      .spw_s_o      (spw_s_out),
      .spw_d_i      (1'b0),
      .spw_s_i      (1'b0)
  );

  always #(Period / 2) clk = ~clk;

  initial begin
    #(CalPhase);
    forever #(CalPeriod / 2) cal_clk = ~cal_clk;
  end

  // Present a sample with odd parity on every calorimeter edge once both resets are released
  always @(negedge cal_clk) begin
    cal_valid <= cal_run;
    if (cal_run) begin
      cal_sum <= cal_sum + cal_sum_t'(16'h1357);
      cal_par <= ~^(cal_sum + cal_sum_t'(16'h1357));
      cal_samples <= cal_samples + 1;
    end
  end

  initial begin
    int unknown_ticks;
    logic [7:0] control;

    // Fall before the first clock edge, so that the asynchronous resets see an edge
    #(Period / 4);
    $display("gate: control outputs before reset: %b, towers read %b",
             {trig_accept, acc_tvalid, rec_tvalid, pready, pslverr, irq, spw_d_out, spw_s_out},
             tower_read);
    rst_n = 1'b0;
    cal_rst_n = 1'b0;
    $display("gate: reset asserted");
    repeat (ResetTicks) @(posedge clk);

    // Release away from the clock edge
    #(Period / 4);
    rst_n = 1'b1;
    cal_rst_n = 1'b1;
    cal_run = 1'b1;
    $display("gate: reset released");
    repeat (SettleTicks) @(posedge clk);

    // Check the control outputs with idle inputs and the receive pair at its idle level
    unknown_ticks = 0;
    for (int tick = 0; tick < CheckTicks; tick++) begin
      @(negedge clk);
      control = {trig_accept, acc_tvalid, rec_tvalid, pready, pslverr, irq, spw_d_out, spw_s_out};
      if ($isunknown({control, tower_read})) begin
        if (unknown_ticks < 8) begin
          $display("gate: tick %0d control outputs unknown: trig_accept %b tower_read %b acc_tvalid %b rec_tvalid %b pready %b pslverr %b irq %b spw_d %b spw_s %b",
                   tick, trig_accept, tower_read, acc_tvalid, rec_tvalid, pready, pslverr, irq,
                   spw_d_out, spw_s_out);
        end
        unknown_ticks++;
      end
      if (tick % 100 == 99) $display("gate: %0d ticks checked", tick + 1);
    end

    if (unknown_ticks != 0) begin
      $error("gate: control outputs unknown on %0d of %0d ticks", unknown_ticks, CheckTicks);
    end else begin
      $display("gate: control outputs known on all %0d ticks", CheckTicks);
      $display("gate: %0d calorimeter samples presented", cal_samples);
    end
    $finish;
  end
endmodule

// Readout image word

`include "vt_assert.svh"

module vt_ro_image
  import vt_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  cfg_bus_t                   cfg_i,
    output code_t                      cfg_rdata_o,
    output logic     [WindowWidth-1:0] next_window_len_o,
    output logic     [    NumBusy-1:0] next_busy_enable_o
);

  localparam ro_ctrl_t DefinedWord = '{reserved: '0, busy_enable: '1, window_len: '1};

  ro_ctrl_t active_next;

  // Hold the three images and present the word in use on the next tick
  vt_img_bank #(
      .NumWords   (1),
      .BaseAddr   (ImgRoCtrl),
      .DefinedBits(DefinedWord),
      .ResetValue (DefaultRoCtrl),
      .ActiveNext (1'b1)
  ) u_word (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .other_rdata_i('0),
      .cfg_rdata_o  (cfg_rdata_o),
      .active_o     (active_next)
  );

  assign next_window_len_o  = active_next.window_len;
  assign next_busy_enable_o = active_next.busy_enable;

  // Reserved bits of the next word are not presented
  logic unused_reserved;
  assign unused_reserved = ^active_next.reserved;

  `VT_ASSERT(NextWordKnown, !$isunknown({next_window_len_o, next_busy_enable_o}))

endmodule

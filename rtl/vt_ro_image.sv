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

  localparam ro_ctrl_t DefaultWord = ro_ctrl_t'(DefaultRoCtrl);

  ro_ctrl_t staging_d, staging_q;
  ro_ctrl_t active_d, active_q;
  ro_ctrl_t last_good_d, last_good_q;
  ro_ctrl_t write_word;
  ro_ctrl_t read_word;
  logic write_hit;
  logic read_hit;
  ro_ctrl_t read_word_q;
  code_t rdata_q;

  // Keep the defined fields only
  always_comb begin
    write_word = ro_ctrl_t'(cfg_i.wdata[DataWidth-1:0]);
    write_word.reserved = '0;
  end

  assign write_hit = cfg_i.wr && (cfg_i.addr == ImgRoCtrl);
  assign read_hit  = cfg_i.rd && (cfg_i.addr == ImgRoCtrl);

  // Apply writes and image copies
  // A copy overrides a write to the same image on the switch tick; the configuration master
  // drops scrubber writes at a switch, so the two never meet in normal operation.
  always_comb begin
    staging_d   = staging_q;
    active_d    = active_q;
    last_good_d = last_good_q;
    if (write_hit) begin
      case (cfg_i.img)
        ImgStaging:  staging_d = write_word;
        ImgActive:   active_d = write_word;
        ImgLastGood: last_good_d = write_word;
        default:     ;
      endcase
    end
    if (cfg_i.commit) begin
      last_good_d = active_q;
      active_d    = staging_q;
    end else if (cfg_i.restore) begin
      active_d = last_good_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staging_q   <= DefaultWord;
      active_q    <= DefaultWord;
      last_good_q <= DefaultWord;
    end else begin
      staging_q   <= staging_d;
      active_q    <= active_d;
      last_good_q <= last_good_d;
    end
  end

  // Select the word to read
  always_comb begin
    read_word = '0;
    if (read_hit) begin
      case (cfg_i.img)
        ImgStaging:  read_word = staging_q;
        ImgActive:   read_word = active_q;
        ImgLastGood: read_word = last_good_q;
        default:     read_word = '0;
      endcase
    end
  end

  // Answer two ticks after the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_word_q <= '0;
      rdata_q     <= '0;
    end else begin
      read_word_q <= read_word;
      rdata_q     <= code_t'(read_word_q);
    end
  end

  assign cfg_rdata_o = rdata_q;
  // Present the word in use on the next tick
  assign next_window_len_o = active_d.window_len;
  assign next_busy_enable_o = active_d.busy_enable;

  // Check the bus
  `VT_ASSERT(OneCopyAtATime, !(cfg_i.commit && cfg_i.restore))
  `VT_ASSERT(OneOperationPerTick, !(cfg_i.wr && cfg_i.rd))
  `VT_ASSERT(ReservedBitsZero, active_q.reserved == '0 && staging_q.reserved == '0)
  `VT_ASSERT(ReadAnsweredAfterTwo, $past(read_hit, CfgReadLatency) || cfg_rdata_o == '0)
  `VT_COVER(CommitSeen, cfg_i.commit)
  `VT_COVER(RestoreSeen, cfg_i.restore)

endmodule

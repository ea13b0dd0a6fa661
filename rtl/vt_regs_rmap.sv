// RMAP target registers

`include "vt_assert.svh"

module vt_regs_rmap
  import vt_pkg::*;
#(
    localparam int unsigned WordWidth = 7
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Register access
    input  logic         [WordWidth-1:0] word_i,
    output logic                         known_o,
    output logic                         read_only_o,
    output logic         [DataWidth-1:0] rdata_o,
    input  logic                         write_i,
    input  logic         [WordWidth-1:0] write_word_i,
    input  logic         [DataWidth-1:0] wdata_i,
    // RMAP target
    output rmap_cfg_t                    rmap_cfg_o,
    input  rmap_result_t                 result_i,
    input  rmap_events_t                 events_i,
    output logic                         irq_o
);

  localparam rmap_cfg_t CtrlReset = '{enable: 1'b1, addr: RmapLogicalAddrReset, key: 8'h00};

  typedef logic [WordWidth-1:0] word_t;

  typedef enum logic [WordWidth-1:0] {
    RegRmapCtrl   = 7'h5A,
    RegRmapStatus = 7'h5B
  } reg_e;

  // Counters of the target, two to a word from RMAP_COUNT0, low half first
  typedef enum int unsigned {
    CountDone,
    CountError,
    CountHeader,
    CountDiscarded,
    CountReplySent,
    CountReplyDropped,
    NumCounts
  } count_e;

  typedef logic [SpwCountWidth-1:0] count_t;

  localparam word_t CountBase = 7'h5C;
  localparam word_t CountWords = word_t'(NumCounts / 2);
  localparam int unsigned CountWordWidth = $clog2(NumCounts / 2);

  // Read two counters as one word
  function automatic logic [DataWidth-1:0] count_word(count_t [NumCounts-1:0] counts,
                                                      logic [CountWordWidth-1:0] index);
    return {counts[2*index+1], counts[2*index]};
  endfunction

  rmap_cfg_t ctrl_q;
  rmap_status_e status_q;
  logic [RmapTidWidth-1:0] tid_q;
  count_t [NumCounts-1:0] count;

  // Decode the read
  always_comb begin
    known_o = 1'b1;
    read_only_o = 1'b0;
    rdata_o = '0;
    if (word_i >= CountBase && word_i < CountBase + CountWords) begin
      read_only_o = 1'b1;
      rdata_o = count_word(count, CountWordWidth'(word_i - CountBase));
    end else begin
      unique case (word_i)
        RegRmapCtrl: begin
          rdata_o[0]     = ctrl_q.enable;
          rdata_o[15:8]  = ctrl_q.addr;
          rdata_o[23:16] = ctrl_q.key;
        end
        RegRmapStatus: begin
          read_only_o    = 1'b1;
          rdata_o[7:0]   = status_q;
          rdata_o[31:16] = tid_q;
        end
        default: known_o = 1'b0;
      endcase
    end
  end

  // Apply writes in the access cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= CtrlReset;
    end else if (write_i && write_word_i == RegRmapCtrl) begin
      ctrl_q.enable <= wdata_i[0];
      ctrl_q.addr   <= wdata_i[15:8];
      ctrl_q.key    <= wdata_i[23:16];
    end
  end

  // Keep the outcome of the last command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= RmapOk;
      tid_q    <= '0;
    end else if (result_i.valid) begin
      status_q <= result_i.status;
      tid_q    <= result_i.tid;
    end
  end

  // Count the target's events
  // The events are registered first, so a count shows two ticks after its event and the
  // interrupt is set two ticks after a command error or a header error.
  logic [NumCounts-1:0] count_event, count_event_delayed;
  logic irq_event_q;

  always_comb begin
    count_event[CountDone] = events_i.done;
    count_event[CountError] = events_i.error;
    count_event[CountHeader] = events_i.header;
    count_event[CountDiscarded] = events_i.discarded;
    count_event[CountReplySent] = events_i.reply_sent;
    count_event[CountReplyDropped] = events_i.reply_dropped;
  end

  vt_count_bank #(
      .NumCounts (NumCounts),
      .CountWidth(SpwCountWidth)
  ) u_counts (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i(count_event),
      .event_o(count_event_delayed),
      .count_o(count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_event_q <= 1'b0;
    end else begin
      irq_event_q <= events_i.error || events_i.header;
    end
  end

  // Outputs
  assign rmap_cfg_o = ctrl_q;
  assign irq_o = irq_event_q;

  // Only the control word takes written bits
  logic unused_wdata;

  assign unused_wdata = ^{wdata_i[DataWidth-1:24], wdata_i[7:1]};

  // The delayed events are not needed here
  logic unused_count_event;

  assign unused_count_event = ^count_event_delayed;

  // Results and interrupt
  `VT_ASSUME(DoneIsStatusZero, events_i.done == (result_i.valid && result_i.status == RmapOk))
  `VT_ASSUME(ErrorIsStatusOther, events_i.error == (result_i.valid && result_i.status != RmapOk))
  `VT_ASSUME(HeaderErrorEndsNoCommand, !(events_i.header && result_i.valid))
  `VT_ASSERT(IrqEventAfterError, (events_i.error || events_i.header) |=> irq_o)
  `VT_ASSERT(StatusOnlyAtEnd, !$stable({status_q, tid_q}) |-> $past(result_i.valid))

  `VT_COVER(CommandFailed, result_i.valid && result_i.status != RmapOk)
  `VT_COVER(HeaderError, events_i.header)
  `VT_COVER(CtrlWritten, write_i && write_word_i == RegRmapCtrl)

endmodule

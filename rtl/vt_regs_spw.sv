// SpaceWire port and time-code registers

`include "vt_assert.svh"

module vt_regs_spw
  import vt_pkg::*;
#(
    localparam int unsigned WordWidth = 7
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Register access
    input  logic           [WordWidth-1:0] word_i,
    input  logic                           read_i,
    input  master_e                        read_master_i,
    input  logic           [DataWidth-1:0] setup_wdata_i,
    output logic                           known_o,
    output logic                           read_only_o,
    output logic                           refused_o,
    output logic           [DataWidth-1:0] rdata_o,
    input  logic                           write_i,
    input  master_e                        write_master_i,
    input  logic           [WordWidth-1:0] write_word_i,
    input  logic           [DataWidth-1:0] wdata_i,
    input  logic                           command_end_i,
    // SpaceWire port
    output spw_cfg_t                       spw_cfg_o,
    input  spw_status_t                    spw_status_i,
    input  spw_events_t                    spw_events_i,
    input  logic                           spw_abandon_i,
    output logic                           spw_irq_o,
    // Time codes
    output spw_tc_cfg_t                    tc_cfg_o,
    input  spw_tc_status_t                 tc_status_i,
    input  spw_tc_events_t                 tc_events_i,
    output logic                           tc_irq_o
);

  localparam logic [7:0] SpwRateReset = 8'd48;
  localparam logic [SpwTimeoutWidth-1:0] SpwCreditTimeoutReset = 24'd48_000;

  typedef logic [WordWidth-1:0] word_t;

  typedef enum logic [WordWidth-1:0] {
    RegSpwCtrl     = 7'h48,
    RegSpwRate     = 7'h49,
    RegSpwCreditTo = 7'h4A,
    RegSpwStatus   = 7'h4B,
    RegTcCtrl      = 7'h51,
    RegTcTx        = 7'h52,
    RegTcRx        = 7'h53,
    RegTcTimeLo    = 7'h54,
    RegTcTimeHi    = 7'h55,
    RegTcCode      = 7'h56,
    RegTcCount0    = 7'h57,
    RegTcCount1    = 7'h58,
    RegTcCount2    = 7'h59
  } reg_e;

  // Counters of the SpaceWire port, two to a word from SPW_ERRORS0 to SPW_PACKETS, low half first
  typedef enum int unsigned {
    SpwCountDisconnect,
    SpwCountParity,
    SpwCountEscape,
    SpwCountCredit,
    SpwCountSequence,
    SpwCountStartTimeout,
    SpwCountResent,
    SpwCountAbandoned,
    SpwCountReceived,
    SpwCountSent,
    NumSpwCounts
  } spw_count_e;

  typedef logic [SpwCountWidth-1:0] spw_count_t;

  localparam word_t SpwCountBase = 7'h4C;
  localparam word_t SpwCountWords = word_t'(NumSpwCounts / 2);
  localparam int unsigned SpwWordWidth = $clog2(NumSpwCounts / 2);

  // Counters of the time codes, two to a word from SPW_TC_COUNT0, low half first
  typedef enum int unsigned {
    TcCountTick,
    TcCountOutOfStep,
    TcCountReserved,
    TcCountSent,
    TcCountLost,
    NumTcCounts
  } tc_count_e;

  // Read two counters of the SpaceWire port as one word
  function automatic logic [DataWidth-1:0] spw_count_word(spw_count_t [NumSpwCounts-1:0] counts,
                                                          logic [SpwWordWidth-1:0] index);
    return {counts[2*index+1], counts[2*index]};
  endfunction

  spw_cfg_t spw_cfg_q;
  logic clear_pending_q;
  spw_count_t [NumSpwCounts-1:0] spw_count;
  logic tc_master_q;
  logic [NumMasters-1:0][DataWidth-1:0] tc_time_hi_q;
  spw_code_t [NumMasters-1:0] tc_code_q;
  spw_count_t [NumTcCounts-1:0] tc_count;

  // Decode the read
  always_comb begin
    known_o = 1'b1;
    read_only_o = 1'b0;
    rdata_o = '0;
    if (word_i >= SpwCountBase && word_i < SpwCountBase + SpwCountWords) begin
      read_only_o = 1'b1;
      rdata_o = spw_count_word(spw_count, SpwWordWidth'(word_i - SpwCountBase));
    end else begin
      unique case (word_i)
        RegSpwCtrl: begin
          rdata_o[0]     = spw_cfg_q.enable;
          rdata_o[1]     = spw_cfg_q.addr_enable;
          rdata_o[2]     = spw_cfg_q.pid_enable;
          rdata_o[15:8]  = spw_cfg_q.addr;
          rdata_o[17:16] = spw_cfg_q.route;
          rdata_o[31:24] = spw_cfg_q.pid;
        end
        RegSpwRate: begin
          rdata_o[7:0] = spw_cfg_q.rate;
        end
        RegSpwCreditTo: begin
          rdata_o[SpwTimeoutWidth-1:0] = spw_cfg_q.credit_timeout;
        end
        RegSpwStatus: begin
          read_only_o    = 1'b1;
          rdata_o[2:0]   = spw_status_i.state;
          rdata_o[13:8]  = spw_status_i.tx_credit;
          rdata_o[21:16] = spw_status_i.rx_credit;
        end
        RegTcCtrl: begin
          rdata_o[0] = tc_master_q;
        end
        RegTcTx: begin
          rdata_o[SpwTimeWidth-1:0] = tc_status_i.tx_time;
        end
        RegTcRx: begin
          read_only_o = 1'b1;
          rdata_o[SpwTimeWidth-1:0] = tc_status_i.rx_time;
          rdata_o[15:8] = tc_status_i.last_code;
        end
        RegTcTimeLo: begin
          read_only_o = 1'b1;
          rdata_o = tc_status_i.capture_time[31:0];
        end
        RegTcTimeHi: begin
          read_only_o = 1'b1;
          rdata_o = tc_time_hi_q[read_master_i];
        end
        RegTcCode: begin
          read_only_o  = 1'b1;
          rdata_o[7:0] = tc_code_q[read_master_i];
        end
        RegTcCount0: begin
          read_only_o = 1'b1;
          rdata_o = {tc_count[TcCountOutOfStep], tc_count[TcCountTick]};
        end
        RegTcCount1: begin
          read_only_o = 1'b1;
          rdata_o = {tc_count[TcCountSent], tc_count[TcCountReserved]};
        end
        RegTcCount2: begin
          read_only_o = 1'b1;
          rdata_o[SpwCountWidth-1:0] = tc_count[TcCountLost];
        end
        default: known_o = 1'b0;
      endcase
    end
  end

  // Refuse an enabled identifier outside the user range
  logic [7:0] setup_pid;

  assign setup_pid = setup_wdata_i[31:24];
  assign refused_o = word_i == RegSpwCtrl && setup_wdata_i[2] &&
                     !(setup_pid >= PidUserFirst && setup_pid <= PidUserLast);

  // Apply writes in the access cycle
  // An RMAP write that clears the link enable leaves it set until its command ends, so the
  // command can still be answered. Any later write of SPW_CTRL replaces the pending clear.
  logic ctrl_write, clear_deferred;

  assign ctrl_write = write_i && write_word_i == RegSpwCtrl;
  assign clear_deferred = write_master_i == MasterRmap && !wdata_i[0] && spw_cfg_q.enable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spw_cfg_q.enable <= 1'b0;
      clear_pending_q  <= 1'b0;
    end else if (ctrl_write) begin
      spw_cfg_q.enable <= wdata_i[0] || clear_deferred;
      clear_pending_q  <= clear_deferred;
    end else if (command_end_i && clear_pending_q) begin
      spw_cfg_q.enable <= 1'b0;
      clear_pending_q  <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spw_cfg_q.addr_enable <= 1'b0;
      spw_cfg_q.addr <= '0;
      spw_cfg_q.pid_enable <= 1'b0;
      spw_cfg_q.pid <= '0;
      spw_cfg_q.route <= '0;
      spw_cfg_q.rate <= SpwRateReset;
      spw_cfg_q.credit_timeout <= SpwCreditTimeoutReset;
      tc_master_q <= 1'b0;
    end else if (write_i) begin
      unique case (write_word_i)
        RegSpwCtrl: begin
          spw_cfg_q.addr_enable <= wdata_i[1];
          spw_cfg_q.addr        <= wdata_i[15:8];
          spw_cfg_q.pid_enable  <= wdata_i[2];
          spw_cfg_q.pid         <= wdata_i[31:24];
          spw_cfg_q.route       <= wdata_i[17:16];
        end
        RegSpwRate: begin
          spw_cfg_q.rate <= wdata_i[7:0];
        end
        RegSpwCreditTo: begin
          spw_cfg_q.credit_timeout <= wdata_i[SpwTimeoutWidth-1:0];
        end
        RegTcCtrl: begin
          tc_master_q <= wdata_i[0];
        end
        default: ;
      endcase
    end
  end

  // Count the SpaceWire events
  // The events are registered at the port's edge, so a count shows two ticks after its event,
  // and the interrupt is set on the same tick as the other sources would set theirs.
  logic [NumSpwCounts-1:0] spw_count_event, spw_count_event_delayed;
  logic spw_irq_event_q;

  always_comb begin
    spw_count_event[SpwCountDisconnect] = spw_events_i.disconnect;
    spw_count_event[SpwCountParity] = spw_events_i.parity;
    spw_count_event[SpwCountEscape] = spw_events_i.escape;
    spw_count_event[SpwCountCredit] = spw_events_i.credit;
    spw_count_event[SpwCountSequence] = spw_events_i.char_sequence;
    spw_count_event[SpwCountStartTimeout] = spw_events_i.start_timeout;
    spw_count_event[SpwCountResent] = spw_events_i.resent;
    spw_count_event[SpwCountAbandoned] = spw_abandon_i;
    spw_count_event[SpwCountReceived] = spw_events_i.received;
    spw_count_event[SpwCountSent] = spw_events_i.sent;
  end

  vt_count_bank #(
      .NumCounts (NumSpwCounts),
      .CountWidth(SpwCountWidth)
  ) u_spw_counts (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i(spw_count_event),
      .event_o(spw_count_event_delayed),
      .count_o(spw_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spw_irq_event_q <= 1'b0;
    end else begin
      spw_irq_event_q <= spw_events_i.left_run || spw_events_i.start_timeout ||
          spw_events_i.credit_timeout || spw_abandon_i;
    end
  end

  // Latch the high half of the capture and its code when the low half is read
  // Each master reads into its own latch, so neither tears the other's pair.
  logic tc_latch_read;

  assign tc_latch_read = read_i && word_i == RegTcTimeLo;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tc_time_hi_q <= '0;
      tc_code_q <= '0;
    end else if (tc_latch_read) begin
      tc_time_hi_q[read_master_i] <= tc_status_i.capture_time[63:32];
      tc_code_q[read_master_i] <= tc_status_i.capture_code;
    end
  end

  // Count the time-code events
  // These are registered at the port's edge too. The registered tick also sets the interrupt,
  // so its status bit is set two ticks after the tick on which the port takes the code.
  logic [NumTcCounts-1:0] tc_count_event, tc_count_event_delayed;

  always_comb begin
    tc_count_event[TcCountTick] = tc_events_i.tick;
    tc_count_event[TcCountOutOfStep] = tc_events_i.out_of_step;
    tc_count_event[TcCountReserved] = tc_events_i.reserved;
    tc_count_event[TcCountSent] = tc_events_i.sent;
    tc_count_event[TcCountLost] = tc_events_i.lost;
  end

  vt_count_bank #(
      .NumCounts (NumTcCounts),
      .CountWidth(SpwCountWidth)
  ) u_tc_counts (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i(tc_count_event),
      .event_o(tc_count_event_delayed),
      .count_o(tc_count)
  );

  // Outputs
  // A write of SPW_TC_TX goes to the port on its access tick, so the port's counter holds the
  // value from the next tick, as a register written here would.
  assign spw_cfg_o = spw_cfg_q;
  assign spw_irq_o = spw_irq_event_q;
  assign tc_cfg_o.master = tc_master_q;
  assign tc_cfg_o.tx_write = write_i && write_word_i == RegTcTx;
  assign tc_cfg_o.tx_value = wdata_i[SpwTimeWidth-1:0];
  assign tc_irq_o = tc_count_event_delayed[TcCountTick];

  // Only SPW_CTRL's identifier is judged from the setup data
  logic unused_setup_wdata;

  assign unused_setup_wdata = ^{setup_wdata_i[23:3], setup_wdata_i[1:0]};

  // Only the time-code tick is taken from the delayed events
  logic unused_count_event;

  assign unused_count_event = ^{spw_count_event_delayed, tc_count_event_delayed[NumTcCounts-1:1]};

  // Latches
  for (genvar master = 0; master < NumMasters; master++) begin : gen_latch_check
    `VT_ASSERT(LatchOnlyOnOwnLowRead,
               !$stable(
                   {tc_time_hi_q[master], tc_code_q[master]}
               ) |-> $past(
                   tc_latch_read && read_master_i == master_e'(master)
               ))
  end
  `VT_ASSERT(PidInUserRange,
             spw_cfg_q.pid_enable |-> spw_cfg_q.pid inside {[PidUserFirst : PidUserLast]})
  `VT_ASSERT(ClearPendingOnlyEnabled, clear_pending_q |-> spw_cfg_q.enable)
  `VT_ASSERT(TxWriteOnlyOnWrite, tc_cfg_o.tx_write |-> write_i)
`ifndef SYNTHESIS
  // Note a capture that lands after a low-word read
  logic captured_since_read_q;
  logic [TimeWidth-1:0] tc_capture_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      captured_since_read_q <= 1'b0;
    end else if (tc_latch_read) begin
      captured_since_read_q <= 1'b0;
    end else if (tc_status_i.capture_time != tc_capture_prev_q) begin
      captured_since_read_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tc_capture_prev_q <= '0;
    end else begin
      tc_capture_prev_q <= tc_status_i.capture_time;
    end
  end
`endif

  `VT_COVER(CaptureBetweenReads, read_i && word_i == RegTcTimeHi && captured_since_read_q)
  `VT_COVER(TxWritten, tc_cfg_o.tx_write)
  `VT_COVER(DeferredClearApplied, !ctrl_write && command_end_i && clear_pending_q)
  `VT_COVER(DeferredClearCancelled, ctrl_write && clear_pending_q && !clear_deferred)

endmodule

// SpaceWire port registers

`include "vt_assert.svh"

module vt_regs_spw
  import vt_pkg::*;
#(
    localparam int unsigned WordWidth = 7
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Register access
    input  logic        [WordWidth-1:0] word_i,
    output logic                        known_o,
    output logic                        read_only_o,
    output logic        [DataWidth-1:0] rdata_o,
    input  logic                        write_i,
    input  logic        [WordWidth-1:0] write_word_i,
    input  logic        [DataWidth-1:0] wdata_i,
    // SpaceWire port
    output spw_cfg_t                    spw_cfg_o,
    input  spw_status_t                 spw_status_i,
    input  spw_events_t                 spw_events_i,
    input  logic                        spw_abandon_i,
    output logic                        spw_irq_o
);

  localparam logic [7:0] SpwRateReset = 8'd48;
  localparam logic [SpwTimeoutWidth-1:0] SpwCreditTimeoutReset = 24'd48_000;

  typedef logic [WordWidth-1:0] word_t;

  typedef enum logic [WordWidth-1:0] {
    RegSpwCtrl     = 7'h48,
    RegSpwRate     = 7'h49,
    RegSpwCreditTo = 7'h4A,
    RegSpwStatus   = 7'h4B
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

  // Read two counters of the SpaceWire port as one word
  function automatic logic [DataWidth-1:0] spw_count_word(spw_count_t [NumSpwCounts-1:0] counts,
                                                          logic [SpwWordWidth-1:0] index);
    return {counts[2*index+1], counts[2*index]};
  endfunction

  spw_cfg_t spw_cfg_q;
  spw_count_t [NumSpwCounts-1:0] spw_count_q;

  // Decode the read
  always_comb begin
    known_o = 1'b1;
    read_only_o = 1'b0;
    rdata_o = '0;
    if (word_i >= SpwCountBase && word_i < SpwCountBase + SpwCountWords) begin
      read_only_o = 1'b1;
      rdata_o = spw_count_word(spw_count_q, SpwWordWidth'(word_i - SpwCountBase));
    end else begin
      unique case (word_i)
        RegSpwCtrl: begin
          rdata_o[0]     = spw_cfg_q.enable;
          rdata_o[1]     = spw_cfg_q.addr_enable;
          rdata_o[15:8]  = spw_cfg_q.addr;
          rdata_o[17:16] = spw_cfg_q.route;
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
        default: known_o = 1'b0;
      endcase
    end
  end

  // Apply writes in the access cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spw_cfg_q.enable <= 1'b0;
      spw_cfg_q.addr_enable <= 1'b0;
      spw_cfg_q.addr <= '0;
      spw_cfg_q.route <= '0;
      spw_cfg_q.rate <= SpwRateReset;
      spw_cfg_q.credit_timeout <= SpwCreditTimeoutReset;
    end else if (write_i) begin
      unique case (write_word_i)
        RegSpwCtrl: begin
          spw_cfg_q.enable      <= wdata_i[0];
          spw_cfg_q.addr_enable <= wdata_i[1];
          spw_cfg_q.addr        <= wdata_i[15:8];
          spw_cfg_q.route       <= wdata_i[17:16];
        end
        RegSpwRate: begin
          spw_cfg_q.rate <= wdata_i[7:0];
        end
        RegSpwCreditTo: begin
          spw_cfg_q.credit_timeout <= wdata_i[SpwTimeoutWidth-1:0];
        end
        default: ;
      endcase
    end
  end

  // Count the SpaceWire events
  // The events are registered at the port's edge, so a count shows two ticks after its event,
  // and the interrupt is set on the same tick as the other sources would set theirs.
  logic [NumSpwCounts-1:0] spw_count_event_q;
  logic spw_irq_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spw_count_event_q <= '0;
      spw_irq_event_q   <= 1'b0;
      spw_count_q       <= '0;
    end else begin
      spw_count_event_q[SpwCountDisconnect] <= spw_events_i.disconnect;
      spw_count_event_q[SpwCountParity] <= spw_events_i.parity;
      spw_count_event_q[SpwCountEscape] <= spw_events_i.escape;
      spw_count_event_q[SpwCountCredit] <= spw_events_i.credit;
      spw_count_event_q[SpwCountSequence] <= spw_events_i.char_sequence;
      spw_count_event_q[SpwCountStartTimeout] <= spw_events_i.start_timeout;
      spw_count_event_q[SpwCountResent] <= spw_events_i.resent;
      spw_count_event_q[SpwCountAbandoned] <= spw_abandon_i;
      spw_count_event_q[SpwCountReceived] <= spw_events_i.received;
      spw_count_event_q[SpwCountSent] <= spw_events_i.sent;
      spw_irq_event_q <= spw_events_i.left_run || spw_events_i.start_timeout ||
          spw_events_i.credit_timeout || spw_abandon_i;
      for (int unsigned count = 0; count < NumSpwCounts; count++) begin
        if (spw_count_event_q[count] && spw_count_q[count] != '1) begin
          spw_count_q[count] <= spw_count_q[count] + 1'b1;
        end
      end
    end
  end

  // Outputs
  assign spw_cfg_o = spw_cfg_q;
  assign spw_irq_o = spw_irq_event_q;

  // No field reaches the top byte of a write
  logic unused_wdata;

  assign unused_wdata = ^wdata_i[DataWidth-1:SpwTimeoutWidth];

endmodule

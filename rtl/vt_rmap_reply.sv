// RMAP reply builder

`include "vt_assert.svh"

module vt_rmap_reply
  import vt_pkg::*;
#(
    parameter  int unsigned ReplyAddrBytes  = 12,
    localparam int unsigned ReplyIndexWidth = $clog2(ReplyAddrBytes + 1),
    localparam int unsigned WordIndexWidth  = $clog2(RmapBufferWords)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Command
    input  logic                                    start_i,
    input  logic                                    stop_i,
    input  logic         [                5:0]      instr_i,
    input  rmap_status_e                            status_i,
    input  logic         [                7:0]      target_i,
    input  logic         [                7:0]      initiator_i,
    input  logic         [   RmapTidWidth-1:0]      tid_i,
    input  logic         [               23:0]      length_i,
    input  logic         [ ReplyAddrBytes-1:0][7:0] reply_addr_i,
    input  logic         [ReplyIndexWidth-1:0]      reply_addr_first_i,
    input  logic                                    reply_addr_found_i,
    // Reply characters
    output logic                                    valid_o,
    output spw_nchar_t                              char_o,
    input  logic                                    take_i,
    // Buffer read port
    output logic                                    buf_re_o,
    output logic         [ WordIndexWidth-1:0]      buf_raddr_o,
    input  logic         [      DataWidth-1:0]      buf_rdata_i
);

  localparam int unsigned DataCountWidth = $clog2(RmapBufferWords * 4 + 1);

  typedef logic [ReplyIndexWidth-1:0] reply_index_t;
  typedef logic [DataCountWidth-1:0] data_count_t;

  typedef enum logic [4:0] {
    PhIdle,
    PhReplyAddr,
    PhInitiator,
    PhProtocol,
    PhInstr,
    PhStatus,
    PhTarget,
    PhTidHigh,
    PhTidLow,
    PhReserved,
    PhLengthHigh,
    PhLengthMid,
    PhLengthLow,
    PhHeaderCrc,
    PhData,
    PhDataCrc,
    PhEop,
    PhWait
  } phase_e;

  // Reply form and length
  logic                read_form;
  logic                has_data;
  logic         [23:0] reply_length;
  reply_index_t        reply_addr_end;

  assign read_form      = !instr_i[5];
  assign has_data       = read_form && status_i == RmapOk;
  assign reply_length   = has_data ? length_i : '0;
  assign reply_addr_end = reply_index_t'({instr_i[1:0], 2'b00});

  phase_e                            phase_q;
  phase_e                            phase_d;
  logic                              valid_q;
  logic                              valid_d;
  spw_nchar_t                        char_q;
  spw_nchar_t                        char_d;
  logic         [               7:0] crc_q;
  logic         [               7:0] crc_d;
  reply_index_t                      addr_index_q;
  reply_index_t                      addr_index_d;
  data_count_t                       data_left_q;
  data_count_t                       data_left_d;
  logic         [     DataWidth-1:0] word_q;
  logic         [     DataWidth-1:0] word_d;
  logic         [WordIndexWidth-1:0] read_word_q;
  logic         [WordIndexWidth-1:0] read_word_d;

  // Pick the next character
  phase_e                            next_phase;
  logic         [               7:0] next_byte;

  always_comb begin
    next_phase   = phase_q;
    next_byte    = '0;
    word_d       = word_q;
    read_word_d  = read_word_q;
    data_left_d  = data_left_q;
    addr_index_d = addr_index_q;

    unique case (phase_q)
      PhReplyAddr: begin
        if (addr_index_q == reply_addr_end) begin
          next_phase = PhInitiator;
          next_byte  = initiator_i;
        end else begin
          next_byte    = reply_addr_i[addr_index_q];
          addr_index_d = addr_index_q + 1'b1;
        end
      end
      PhInitiator: begin
        next_phase = PhProtocol;
        next_byte  = RmapProtocolId;
      end
      PhProtocol: begin
        next_phase = PhInstr;
        next_byte  = {2'b00, instr_i};
      end
      PhInstr: begin
        next_phase = PhStatus;
        next_byte  = status_i;
      end
      PhStatus: begin
        next_phase = PhTarget;
        next_byte  = target_i;
      end
      PhTarget: begin
        next_phase = PhTidHigh;
        next_byte  = tid_i[15:8];
      end
      PhTidHigh: begin
        next_phase = PhTidLow;
        next_byte  = tid_i[7:0];
      end
      PhTidLow: begin
        if (read_form) begin
          next_phase = PhReserved;
          next_byte  = '0;
        end else begin
          next_phase = PhHeaderCrc;
          next_byte  = crc_q;
        end
      end
      PhReserved: begin
        next_phase = PhLengthHigh;
        next_byte  = reply_length[23:16];
      end
      PhLengthHigh: begin
        next_phase = PhLengthMid;
        next_byte  = reply_length[15:8];
      end
      PhLengthMid: begin
        next_phase = PhLengthLow;
        next_byte  = reply_length[7:0];
      end
      PhLengthLow: begin
        next_phase = PhHeaderCrc;
        next_byte  = crc_q;
      end
      PhHeaderCrc: begin
        if (!read_form) begin
          next_phase = PhEop;
        end else if (has_data) begin
          next_phase  = PhData;
          next_byte   = buf_rdata_i[31:24];
          word_d      = buf_rdata_i << 8;
          read_word_d = read_word_q + 1'b1;
          data_left_d = data_count_t'(length_i) - 1'b1;
        end else begin
          next_phase = PhDataCrc;
          next_byte  = '0;
        end
      end
      PhData: begin
        if (data_left_q == '0) begin
          next_phase = PhDataCrc;
          next_byte  = crc_q;
        end else if (data_left_q[1:0] == 2'd0) begin
          next_byte   = buf_rdata_i[31:24];
          word_d      = buf_rdata_i << 8;
          read_word_d = read_word_q + 1'b1;
          data_left_d = data_left_q - 1'b1;
        end else begin
          next_byte   = word_q[31:24];
          word_d      = word_q << 8;
          data_left_d = data_left_q - 1'b1;
        end
      end
      PhDataCrc: begin
        next_phase = PhEop;
      end
      PhEop: begin
        next_phase = PhWait;
      end
      default: ;
    endcase
  end

  // Step through the reply on each take
  // The header CRC starts from the initiator address, and the data CRC from the first data byte.
  always_comb begin
    phase_d = phase_q;
    valid_d = valid_q;
    char_d  = char_q;
    crc_d   = crc_q;

    if (stop_i) begin
      phase_d = PhIdle;
      valid_d = 1'b0;
    end else if (start_i) begin
      valid_d = 1'b1;
      if (reply_addr_found_i) begin
        phase_d = PhReplyAddr;
        char_d  = '{kind: SpwCharData, data: reply_addr_i[reply_addr_first_i]};
        crc_d   = '0;
      end else begin
        phase_d = PhInitiator;
        char_d  = '{kind: SpwCharData, data: initiator_i};
        crc_d   = rmap_crc8('0, initiator_i);
      end
    end else if (take_i) begin
      phase_d = next_phase;
      if (next_phase == PhEop) begin
        char_d = '{kind: SpwCharEop, data: '0};
      end else begin
        char_d = '{kind: SpwCharData, data: next_byte};
      end

      if (next_phase == PhHeaderCrc) begin
        crc_d = '0;
      end else if (next_phase inside {[PhInitiator : PhLengthLow], PhData}) begin
        crc_d = rmap_crc8(crc_q, next_byte);
      end

      if (phase_q == PhEop) begin
        valid_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= PhIdle;
      valid_q      <= 1'b0;
      char_q       <= '0;
      crc_q        <= '0;
      addr_index_q <= '0;
      data_left_q  <= '0;
      word_q       <= '0;
      read_word_q  <= '0;
    end else begin
      phase_q <= phase_d;
      valid_q <= valid_d;
      char_q  <= char_d;
      crc_q   <= crc_d;
      if (start_i) begin
        addr_index_q <= reply_addr_first_i + 1'b1;
        data_left_q  <= '0;
        word_q       <= '0;
        read_word_q  <= '0;
      end else if (take_i) begin
        addr_index_q <= addr_index_d;
        data_left_q  <= data_left_d;
        word_q       <= word_d;
        read_word_q  <= read_word_d;
      end
    end
  end

  assign valid_o     = valid_q;
  assign char_o      = char_q;

  // Keep the next word of the buffer on the read port
  // A word's first byte is loaded at least four takes after its read address is set, so the
  // buffer's registered output is always ready.
  assign buf_re_o    = phase_q != PhIdle;
  assign buf_raddr_o = read_word_q;

  // Check the take handshake
  `VT_ASSERT(TakeOnlyWhenValid, take_i |-> valid_q)
  `VT_ASSERT(StartOnlyWhenIdle, start_i |-> phase_q == PhIdle && !stop_i)
  `VT_ASSERT(StopOnlyWhenStarted, stop_i |-> phase_q != PhIdle)
  `VT_ASSERT(ValidUntilEop,
             valid_q && !stop_i && !(take_i && char_q.kind == SpwCharEop) |=> valid_q)
  `VT_ASSERT(CharHeld, valid_q && !take_i && !stop_i |=> $stable(char_q))
  `VT_ASSERT(ReplyAddrInRange, phase_q == PhReplyAddr |-> addr_index_q <= reply_addr_end)

  `VT_COVER(ReplyWithAddress, start_i && reply_addr_found_i)
  `VT_COVER(ReadReplyWithoutData, take_i && phase_q == PhHeaderCrc && read_form && !has_data)

endmodule

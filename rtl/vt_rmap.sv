// RMAP target

`include "vt_assert.svh"

module vt_rmap
  import vt_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  rmap_cfg_t    cfg_i,
    // Receive queue
    input  logic         rx_valid_i,
    input  spw_nchar_t   rx_char_i,
    output logic         rx_pop_o,
    // Reply to the port
    output logic         reply_valid_o,
    output spw_nchar_t   reply_char_o,
    input  logic         reply_take_i,
    input  logic         reply_sent_i,
    input  logic         reply_drop_i,
    // Register port
    output reg_access_t  reg_req_o,
    input  reg_answer_t  reg_ans_i,
    // Outcome
    output rmap_result_t result_o,
    output rmap_events_t events_o
);

  localparam int unsigned ReplyAddrBytes = 12;
  localparam int unsigned ReplyIndexWidth = $clog2(ReplyAddrBytes + 1);
  localparam int unsigned WordIndexWidth = $clog2(RmapBufferWords);
  localparam int unsigned WordCountWidth = $clog2(RmapBufferWords + 1);
  localparam int unsigned DataCountWidth = $clog2(RmapBufferWords * 4 + 1);
  localparam int unsigned FieldIndexWidth = 2;
  localparam int unsigned AccessAddrWidth = 16;
  localparam logic [AccessAddrWidth:0] AccessAddrEnd = 17'h0_8000;
  localparam logic [8:0] MaxDataLength = 9'd256;

  typedef logic [ReplyIndexWidth-1:0] reply_index_t;
  typedef logic [WordIndexWidth-1:0] word_index_t;
  typedef logic [WordCountWidth-1:0] word_count_t;
  typedef logic [DataCountWidth-1:0] data_count_t;
  typedef logic [FieldIndexWidth-1:0] field_index_t;

  typedef enum logic [4:0] {
    StIdle,
    StProtocol,
    StDiscard,
    StInstr,
    StKey,
    StReplyAddr,
    StInitiator,
    StTid,
    StExtAddr,
    StAddr,
    StLength,
    StHeaderCrc,
    StSkip,
    StDrain,
    StWriteData,
    StWriteAccess,
    StWriteCrc,
    StWriteEop,
    StReadEop,
    StExecute,
    StReply
  } state_e;

  state_e                                 state_q;
  state_e                                 state_d;
  rmap_cfg_t                              cfg_q;
  rmap_cfg_t                              cfg_d;
  logic         [               7:0]      crc_q;
  logic         [               7:0]      crc_d;
  field_index_t                           field_q;
  field_index_t                           field_d;
  logic         [               7:0]      instr_q;
  logic         [               7:0]      instr_d;
  logic         [               7:0]      key_q;
  logic         [               7:0]      key_d;
  logic         [ReplyAddrBytes-1:0][7:0] reply_addr_q;
  logic         [ReplyAddrBytes-1:0][7:0] reply_addr_d;
  reply_index_t                           reply_index_q;
  reply_index_t                           reply_index_d;
  reply_index_t                           reply_first_q;
  reply_index_t                           reply_first_d;
  logic                                   reply_found_q;
  logic                                   reply_found_d;
  logic         [               7:0]      initiator_q;
  logic         [               7:0]      initiator_d;
  logic         [  RmapTidWidth-1:0]      tid_q;
  logic         [  RmapTidWidth-1:0]      tid_d;
  logic         [               7:0]      ext_addr_q;
  logic         [               7:0]      ext_addr_d;
  logic         [              31:0]      addr_q;
  logic         [              31:0]      addr_d;
  logic         [              23:0]      length_q;
  logic         [              23:0]      length_d;
  rmap_status_e                           status_q;
  rmap_status_e                           status_d;
  data_count_t                            data_left_q;
  data_count_t                            data_left_d;
  word_count_t                            words_left_q;
  word_count_t                            words_left_d;
  logic         [     DataWidth-1:0]      word_q;
  logic         [     DataWidth-1:0]      word_d;
  word_index_t                            write_word_q;
  word_index_t                            write_word_d;
  word_index_t                            read_word_q;
  word_index_t                            read_word_d;
  logic                                   buf_we_q;
  logic                                   buf_we_d;
  word_index_t                            buf_waddr_q;
  word_index_t                            buf_waddr_d;
  logic                                   req_q;
  logic                                   req_d;
  logic                                   end_q;
  logic                                   end_d;

  // Command fields
  logic         [               3:0]      code;
  logic                                   cmd_write;
  logic                                   cmd_verify;
  logic                                   cmd_reply;
  logic                                   cmd_increment;

  assign code          = instr_q[5:2];
  assign cmd_write     = instr_q[5];
  assign cmd_verify    = instr_q[4];
  assign cmd_reply     = instr_q[3];
  assign cmd_increment = instr_q[2];

  // Judge the header fields
  // Every field is in a register by the header CRC byte, so only the CRC compare sees the queue.
  logic                             code_known;
  logic                             length_ok;
  logic                             range_ok;
  logic         [AccessAddrWidth:0] access_end;
  rmap_status_e                     header_status;

  assign code_known = (instr_q[7:6] == 2'b01) &&
      (code[3] || code == 4'b0010 || code == 4'b0011 || code == 4'b0111);
  assign length_ok = length_q[1:0] == 2'b00 && length_q != '0 && length_q <= 24'(MaxDataLength);
  assign access_end = {1'b0, addr_q[AccessAddrWidth-1:0]} + (AccessAddrWidth + 1)'(length_q[8:0]);
  assign range_ok = cmd_increment ? (addr_q[31:AccessAddrWidth] == '0 && access_end <= AccessAddrEnd) :
      (addr_q[31:AccessAddrWidth-1] == '0);

  always_comb begin
    if (!code_known) begin
      header_status = RmapBadCommand;
    end else if (key_q != cfg_q.key) begin
      header_status = RmapBadKey;
    end else if (code == 4'b0111 || ext_addr_q != '0 || addr_q[1:0] != 2'b00 || !length_ok ||
                 !range_ok) begin
      header_status = RmapNotPossible;
    end else begin
      header_status = RmapOk;
    end
  end

  // Decide when the queue is read
  // The command ends on the tick its reply counts as sent or is dropped, and the next packet
  // can be read from that tick on.
  logic reply_end;
  logic reading;
  logic pop;
  logic is_data;
  logic is_eep;
  logic [7:0] rx_byte;

  assign reply_end = state_q == StReply && (reply_sent_i || reply_drop_i);
  assign reading   = !(state_q inside {StWriteAccess, StExecute, StReply}) || reply_end;
  assign pop       = rx_valid_i && reading;
  assign rx_pop_o  = pop;
  assign is_data   = rx_char_i.kind == SpwCharData;
  assign is_eep    = rx_char_i.kind == SpwCharEep;
  assign rx_byte   = rx_char_i.data;

  // Decode, execute and finish the command
  logic finish;
  logic header_pass;
  logic ev_header;
  logic ev_discarded;
  logic ack;

  assign ack = reg_ans_i.ack && req_q;

  always_comb begin
    state_d       = state_q;
    cfg_d         = cfg_q;
    crc_d         = crc_q;
    field_d       = field_q;
    instr_d       = instr_q;
    key_d         = key_q;
    reply_addr_d  = reply_addr_q;
    reply_index_d = reply_index_q;
    reply_first_d = reply_first_q;
    reply_found_d = reply_found_q;
    initiator_d   = initiator_q;
    tid_d         = tid_q;
    ext_addr_d    = ext_addr_q;
    addr_d        = addr_q;
    length_d      = length_q;
    status_d      = status_q;
    data_left_d   = data_left_q;
    words_left_d  = words_left_q;
    word_d        = word_q;
    write_word_d  = write_word_q;
    read_word_d   = read_word_q;
    buf_we_d      = 1'b0;
    buf_waddr_d   = buf_waddr_q;
    req_d         = req_q;
    end_d         = 1'b0;
    finish        = 1'b0;
    header_pass   = 1'b0;
    ev_header     = 1'b0;
    ev_discarded  = 1'b0;

    if (reply_end) begin
      state_d = StIdle;
    end

    // Read one character
    if (pop) begin
      unique case (state_q)
        StIdle, StReply: begin
          cfg_d = cfg_i;
          crc_d = rmap_crc8('0, rx_byte);
          if (!is_data) begin
            ev_discarded = 1'b1;
          end else if (cfg_i.enable && rx_byte == cfg_i.addr) begin
            state_d = StProtocol;
          end else begin
            state_d = StDiscard;
          end
        end
        StProtocol: begin
          crc_d = rmap_crc8(crc_q, rx_byte);
          if (!is_data) begin
            ev_discarded = 1'b1;
            state_d      = StIdle;
          end else if (rx_byte == RmapProtocolId) begin
            state_d = StInstr;
          end else begin
            state_d = StDiscard;
          end
        end
        StDiscard: begin
          if (!is_data) begin
            ev_discarded = 1'b1;
            state_d      = StIdle;
          end
        end
        StInstr, StKey, StReplyAddr, StInitiator, StTid, StExtAddr, StAddr, StLength: begin
          crc_d   = rmap_crc8(crc_q, rx_byte);
          field_d = field_q + 1'b1;
          if (!is_data) begin
            ev_header = 1'b1;
            state_d   = StIdle;
          end else begin
            unique case (state_q)
              StInstr: begin
                instr_d = rx_byte;
                state_d = StKey;
              end
              StKey: begin
                key_d         = rx_byte;
                reply_index_d = '0;
                reply_found_d = 1'b0;
                state_d       = (instr_q[1:0] == 2'b00) ? StInitiator : StReplyAddr;
              end
              StReplyAddr: begin
                reply_addr_d[reply_index_q] = rx_byte;
                reply_index_d               = reply_index_q + 1'b1;
                if (!reply_found_q && rx_byte != '0) begin
                  reply_found_d = 1'b1;
                  reply_first_d = reply_index_q;
                end
                if (reply_index_d == reply_index_t'({instr_q[1:0], 2'b00})) begin
                  state_d = StInitiator;
                end
              end
              StInitiator: begin
                initiator_d = rx_byte;
                field_d     = '0;
                state_d     = StTid;
              end
              StTid: begin
                tid_d = {tid_q[7:0], rx_byte};
                if (field_q == 2'd1) begin
                  state_d = StExtAddr;
                end
              end
              StExtAddr: begin
                ext_addr_d = rx_byte;
                field_d    = '0;
                state_d    = StAddr;
              end
              StAddr: begin
                addr_d = {addr_q[23:0], rx_byte};
                if (field_q == 2'd3) begin
                  field_d = '0;
                  state_d = StLength;
                end
              end
              StLength: begin
                length_d = {length_q[15:0], rx_byte};
                if (field_q == 2'd2) begin
                  state_d = StHeaderCrc;
                end
              end
              default: ;
            endcase
          end
        end
        StHeaderCrc: begin
          if (!is_data || rx_byte != crc_q) begin
            ev_header = 1'b1;
            state_d   = is_data ? StSkip : StIdle;
          end else begin
            header_pass  = 1'b1;
            crc_d        = '0;
            status_d     = header_status;
            data_left_d  = data_count_t'(length_q[8:0]);
            words_left_d = word_count_t'(length_q[8:2]);
            write_word_d = '0;
            if (header_status != RmapOk) begin
              state_d = StDrain;
            end else if (cmd_write) begin
              state_d = StWriteData;
            end else begin
              state_d = StReadEop;
            end
          end
        end
        StSkip: begin
          if (!is_data) begin
            state_d = StIdle;
          end
        end
        StDrain: begin
          if (!is_data) begin
            finish = 1'b1;
          end
        end
        StWriteData: begin
          if (!is_data) begin
            status_d = is_eep ? RmapEep : RmapEarlyEop;
            finish   = 1'b1;
          end else begin
            crc_d       = rmap_crc8(crc_q, rx_byte);
            word_d      = {word_q[23:0], rx_byte};
            data_left_d = data_left_q - 1'b1;
            if (data_left_q[1:0] == 2'd1) begin
              if (cmd_verify) begin
                buf_we_d     = 1'b1;
                buf_waddr_d  = write_word_q;
                write_word_d = write_word_q + 1'b1;
                if (data_left_q == data_count_t'(1)) begin
                  state_d = StWriteCrc;
                end
              end else begin
                req_d   = 1'b1;
                state_d = StWriteAccess;
              end
            end
          end
        end
        StWriteCrc: begin
          if (!is_data) begin
            status_d = is_eep ? RmapEep : RmapEarlyEop;
            finish   = 1'b1;
          end else if (rx_byte != crc_q) begin
            status_d = RmapBadDataCrc;
            state_d  = StDrain;
          end else begin
            read_word_d = '0;
            state_d     = StWriteEop;
          end
        end
        StWriteEop, StReadEop: begin
          if (is_data) begin
            status_d = RmapTooMuchData;
            state_d  = StDrain;
          end else if (is_eep) begin
            status_d = RmapEep;
            finish   = 1'b1;
          end else if (state_q == StReadEop || cmd_verify) begin
            read_word_d = word_index_t'(1);
            req_d       = 1'b1;
            state_d     = StExecute;
          end else begin
            finish = 1'b1;
          end
        end
        default: ;
      endcase
    end

    // Take an answer
    if (ack) begin
      req_d = 1'b0;
      if (cmd_increment) begin
        addr_d[AccessAddrWidth-1:0] = addr_q[AccessAddrWidth-1:0] + 16'd4;
      end

      if (state_q == StWriteAccess) begin
        if (reg_ans_i.err) begin
          status_d = RmapNotPossible;
          state_d  = StDrain;
        end else begin
          state_d = (data_left_q == '0) ? StWriteCrc : StWriteData;
        end
      end else begin
        words_left_d = words_left_q - 1'b1;
        read_word_d  = read_word_q + 1'b1;
        if (!cmd_write && !reg_ans_i.err) begin
          word_d       = reg_ans_i.rdata;
          buf_we_d     = 1'b1;
          buf_waddr_d  = write_word_q;
          write_word_d = write_word_q + 1'b1;
        end
        if (reg_ans_i.err) begin
          status_d = RmapNotPossible;
          finish   = 1'b1;
        end else if (words_left_q == word_count_t'(1)) begin
          finish = 1'b1;
        end else begin
          req_d = 1'b1;
        end
      end
    end

    // Reply from the next tick, or end on it
    if (finish) begin
      if (cmd_reply) begin
        state_d = StReply;
      end else begin
        state_d = StIdle;
        end_d   = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StIdle;
      cfg_q         <= '0;
      crc_q         <= '0;
      field_q       <= '0;
      instr_q       <= '0;
      key_q         <= '0;
      reply_addr_q  <= '0;
      reply_index_q <= '0;
      reply_first_q <= '0;
      reply_found_q <= 1'b0;
      initiator_q   <= '0;
      tid_q         <= '0;
      ext_addr_q    <= '0;
      addr_q        <= '0;
      length_q      <= '0;
      status_q      <= RmapOk;
      data_left_q   <= '0;
      words_left_q  <= '0;
      word_q        <= '0;
      write_word_q  <= '0;
      read_word_q   <= '0;
      buf_we_q      <= 1'b0;
      buf_waddr_q   <= '0;
      req_q         <= 1'b0;
      end_q         <= 1'b0;
    end else begin
      state_q       <= state_d;
      cfg_q         <= cfg_d;
      crc_q         <= crc_d;
      field_q       <= field_d;
      instr_q       <= instr_d;
      key_q         <= key_d;
      reply_addr_q  <= reply_addr_d;
      reply_index_q <= reply_index_d;
      reply_first_q <= reply_first_d;
      reply_found_q <= reply_found_d;
      initiator_q   <= initiator_d;
      tid_q         <= tid_d;
      ext_addr_q    <= ext_addr_d;
      addr_q        <= addr_d;
      length_q      <= length_d;
      status_q      <= status_d;
      data_left_q   <= data_left_d;
      words_left_q  <= words_left_d;
      word_q        <= word_d;
      write_word_q  <= write_word_d;
      read_word_q   <= read_word_d;
      buf_we_q      <= buf_we_d;
      buf_waddr_q   <= buf_waddr_d;
      req_q         <= req_d;
      end_q         <= end_d;
    end
  end

  // Buffer of the verified write and read data
  // The verified write reads each word on the tick its access before is answered, so the read
  // port's output register holds the word for the whole access.
  logic                        buf_re;
  word_index_t                 buf_raddr;
  logic        [DataWidth-1:0] buf_rdata;
  logic                        reply_re;
  word_index_t                 reply_raddr;
  logic                        exec_re;

  assign exec_re   = (state_q == StWriteEop) || (state_q == StExecute && cmd_write && ack);
  assign buf_re    = exec_re || reply_re;
  assign buf_raddr = reply_re ? reply_raddr : read_word_q;

  vt_ram_1r1w #(
      .Width(DataWidth),
      .Depth(RmapBufferWords)
  ) u_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (buf_we_q),
      .waddr_i(buf_waddr_q),
      .wdata_i(word_q),
      .re_i   (buf_re),
      .raddr_i(buf_raddr),
      .rdata_o(buf_rdata)
  );

  // Register port
  assign reg_req_o = '{
          req: req_q,
          write: cmd_write,
          addr: addr_q[AccessAddrWidth-1:0],
          wdata: cmd_verify ? buf_rdata : word_q
      };

  // Reply builder
  vt_rmap_reply #(
      .ReplyAddrBytes(ReplyAddrBytes)
  ) u_reply (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (finish && cmd_reply),
      .stop_i            (reply_end),
      .instr_i           (instr_q[5:0]),
      .status_i          (status_q),
      .target_i          (cfg_q.addr),
      .initiator_i       (initiator_q),
      .tid_i             (tid_q),
      .length_i          (length_q),
      .reply_addr_i      (reply_addr_q),
      .reply_addr_first_i(reply_first_q),
      .reply_addr_found_i(reply_found_q),
      .valid_o           (reply_valid_o),
      .char_o            (reply_char_o),
      .take_i            (reply_take_i),
      .buf_re_o          (reply_re),
      .buf_raddr_o       (reply_raddr),
      .buf_rdata_i       (buf_rdata)
  );

  // Outcome and events
  logic command_end;

  assign command_end = end_q || reply_end;

  assign result_o = '{valid: command_end, status: status_q, tid: tid_q};

  assign events_o = '{
          done: command_end && status_q == RmapOk,
          error: command_end && status_q != RmapOk,
          header: ev_header,
          discarded: ev_discarded,
          reply_sent: state_q == StReply && reply_sent_i,
          reply_dropped: state_q == StReply && reply_drop_i
      };

`ifndef SYNTHESIS
  // Follow the command from its header to its end
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (header_pass) begin
      open_q <= 1'b1;
    end else if (command_end) begin
      open_q <= 1'b0;
    end
  end

  `VT_ASSERT(OneCommandAtATime, header_pass |-> !open_q)
  `VT_ASSERT(EndOnlyOfOpenCommand, command_end |-> open_q)
  `VT_ASSERT(OpenUntilEnd, open_q && !command_end |=> open_q)
`endif

  // Check the queue handshake
  `VT_ASSERT(PopOnlyWhenValid, rx_pop_o |-> rx_valid_i)
  `VT_ASSERT(NoPopDuringAccess, reg_req_o.req |-> !rx_pop_o)
  `VT_ASSERT(NoPopWhileReplyOut, reply_valid_o && !reply_drop_i |-> !rx_pop_o)

  // Check the register port
  `VT_ASSERT(AnswerOnlyToRequest, reg_ans_i.ack |-> reg_req_o.req)
  `VT_ASSERT(RequestHeld, reg_req_o.req && !reg_ans_i.ack |=> reg_req_o.req && $stable(reg_req_o))
  `VT_ASSERT(
      RequestAddrLegal,
      reg_req_o.req |-> reg_req_o.addr[1:0] == 2'b00 && {1'b0, reg_req_o.addr} < AccessAddrEnd)
  `VT_ASSERT(RequestKnown, reg_req_o.req |-> !$isunknown(reg_req_o))

  // Check the reply handshake
  `VT_ASSERT(TakeOnlyWhenValid, reply_take_i |-> reply_valid_o)
  `VT_ASSERT(ReplyEndOnlyForReply, reply_sent_i || reply_drop_i |-> state_q == StReply)
  `VT_ASSERT(ReplySentOrDropped, !(reply_sent_i && reply_drop_i))
  `VT_ASSERT(ReplyHeld, reply_valid_o && !reply_take_i && !reply_drop_i |=> reply_valid_o && $stable
                        (reply_char_o))
  `VT_ASSERT(
      ReplyValidUntilEop,
      reply_valid_o && reply_take_i && reply_char_o.kind != SpwCharEop && !reply_drop_i |=> reply_valid_o)
  `VT_ASSERT(ReplyLoweredAfterDrop, reply_drop_i |=> !reply_valid_o)
  `VT_ASSERT(OutputsKnown, !$isunknown({rx_pop_o, reply_valid_o, reg_req_o.req, result_o.valid,
                                        events_o}))

  // Cover every status and the special cases
  `VT_COVER(StatusOk, result_o.valid && result_o.status == RmapOk)
  `VT_COVER(StatusBadCommand, result_o.valid && result_o.status == RmapBadCommand)
  `VT_COVER(StatusBadKey, result_o.valid && result_o.status == RmapBadKey)
  `VT_COVER(StatusBadDataCrc, result_o.valid && result_o.status == RmapBadDataCrc)
  `VT_COVER(StatusEarlyEop, result_o.valid && result_o.status == RmapEarlyEop)
  `VT_COVER(StatusTooMuchData, result_o.valid && result_o.status == RmapTooMuchData)
  `VT_COVER(StatusEep, result_o.valid && result_o.status == RmapEep)
  `VT_COVER(StatusNotPossible, result_o.valid && result_o.status == RmapNotPossible)
  `VT_COVER(PacketDiscarded, events_o.discarded)
  `VT_COVER(HeaderError, events_o.header)
  `VT_COVER(ReplyDropped, events_o.reply_dropped)
  `VT_COVER(AccessRefused, ack && reg_ans_i.err)
  `VT_COVER(VerifiedWriteDone,
            result_o.valid && result_o.status == RmapOk && cmd_write && cmd_verify)
  `VT_COVER(
      ReadOfAllWords,
      result_o.valid && result_o.status == RmapOk && !cmd_write && length_q == 24'(RmapBufferWords * 4))
  `VT_COVER(ReadOnReplyEnd, reply_end && rx_pop_o)

endmodule

// Background scrubber of the active and last-good ECC words

`include "vt_assert.svh"

module vt_cfg_scrub
  import vt_pkg::*;
#(
    localparam int unsigned IndexWidth = $clog2(NumEccWords),
    localparam int unsigned CountWidth = 16
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       enable_i,
    input  logic                       hold_off_i,
    input  logic                       flush_i,
    output logic                       req_o,
    output logic                       write_o,
    output img_sel_e                   img_o,
    output img_addr_t                  addr_o,
    output logic      [IndexWidth-1:0] index_o,
    output code_t                      wdata_o,
    input  logic                       issue_i,
    input  logic                       landed_i,
    input  logic                       rsp_valid_i,
    input  img_sel_e                   rsp_img_i,
    input  logic      [IndexWidth-1:0] rsp_index_i,
    input  logic                       rsp_single_i,
    input  logic                       rsp_double_i,
    input  code_t                      rsp_fixed_i,
    output logic                       drop_younger_o,
    output logic                       active_double_o,
    output logic                       lastgood_double_o,
    output logic                       fix_o,
    output logic      [CountWidth-1:0] fixed_count_o,
    output logic      [CountWidth-1:0] failed_count_o
);

  localparam logic [IndexWidth-1:0] LastIndex = IndexWidth'(NumEccWords - 1);

  typedef struct packed {
    logic [IndexWidth-1:0] index;
    logic                  lastgood;
  } position_t;

  // Alternate active and last-good, then move to the next word
  function automatic position_t successor(position_t position);
    position_t next;
    next = position;
    if (!position.lastgood) begin
      next.lastgood = 1'b1;
    end else begin
      next.lastgood = 1'b0;
      next.index = (position.index == LastIndex) ? '0 : position.index + 1'b1;
    end
    return next;
  endfunction

  position_t next_q, next_d;
  position_t resume_q, resume_d;
  position_t rsp_position;
  position_t wb_position_q, wb_position_d;
  logic wb_valid_q, wb_valid_d;
  code_t wb_data_q, wb_data_d;
  logic [CountWidth-1:0] fixed_q, failed_q;

  assign rsp_position = '{index: rsp_index_i, lastgood: rsp_img_i == ImgLastGood};

  // Track the next read and the oldest unsettled word
  always_comb begin
    next_d = next_q;
    resume_d = resume_q;
    wb_valid_d = wb_valid_q;
    wb_position_d = wb_position_q;
    wb_data_d = wb_data_q;

    if (issue_i) begin
      if (wb_valid_q) begin
        wb_valid_d = 1'b0;
      end else begin
        next_d = successor(next_q);
      end
    end

    if (landed_i) begin
      resume_d = successor(wb_position_q);
    end

    // Queue a correction and read on after it
    // Younger reads are dropped with it, so the correction never overtakes a read of its word.
    if (rsp_valid_i) begin
      if (rsp_single_i) begin
        wb_valid_d = 1'b1;
        wb_position_d = rsp_position;
        wb_data_d = rsp_fixed_i;
        next_d = successor(rsp_position);
      end else begin
        resume_d = successor(rsp_position);
      end
    end

    if (flush_i) begin
      wb_valid_d = 1'b0;
      next_d = resume_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
      resume_q <= '0;
      wb_valid_q <= 1'b0;
      wb_position_q <= '0;
      wb_data_q <= '0;
    end else begin
      next_q <= next_d;
      resume_q <= resume_d;
      wb_valid_q <= wb_valid_d;
      wb_position_q <= wb_position_d;
      wb_data_q <= wb_data_d;
    end
  end

  // Present the write-back ahead of the next read
  position_t request_position;

  assign request_position = wb_valid_q ? wb_position_q : next_q;
  assign req_o = !hold_off_i && (wb_valid_q || enable_i);
  assign write_o = wb_valid_q;
  assign img_o = request_position.lastgood ? ImgLastGood : ImgActive;
  assign addr_o = ImgTableBase + img_addr_t'(request_position.index);
  assign index_o = request_position.index;
  assign wdata_o = wb_data_q;

  // Report results
  assign drop_younger_o = rsp_valid_i && rsp_single_i;
  assign active_double_o = rsp_valid_i && rsp_double_i && rsp_img_i == ImgActive;
  assign lastgood_double_o = rsp_valid_i && rsp_double_i && rsp_img_i == ImgLastGood;
  assign fix_o = landed_i;

  // Count corrections and uncorrectable words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fixed_q  <= '0;
      failed_q <= '0;
    end else begin
      if (landed_i && fixed_q != '1) begin
        fixed_q <= fixed_q + 1'b1;
      end
      if (rsp_valid_i && rsp_double_i && failed_q != '1) begin
        failed_q <= failed_q + 1'b1;
      end
    end
  end

  assign fixed_count_o  = fixed_q;
  assign failed_count_o = failed_q;

  // Scrubber invariants
  `VT_ASSERT(IssueOnlyOnRequest, issue_i |-> req_o)
  `VT_ASSERT(NoIssueOnFlush, issue_i |-> !flush_i)
  `VT_ASSERT(NoIssueOnCorrection, issue_i |-> !drop_younger_o)
  `VT_ASSERT(PositionInRange, next_q.index <= LastIndex && resume_q.index <= LastIndex)
  `VT_ASSERT(ResultIsEcc, rsp_valid_i |-> !(rsp_single_i && rsp_double_i))
  `VT_ASSERT(ResultImage, rsp_valid_i |-> rsp_img_i inside {ImgActive, ImgLastGood})

endmodule

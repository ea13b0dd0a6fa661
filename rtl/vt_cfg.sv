// Configuration bus master and safe reconfiguration

`include "vt_assert.svh"

module vt_cfg
  import vt_pkg::*;
#(
    localparam int unsigned NumCfgIrq    = IrqUpset + 1,
    localparam int unsigned BoundWidth   = 16,
    localparam int unsigned ChannelWidth = $clog2(NumLines)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Config bus
    output cfg_bus_t                           cfg_o,
    input  code_t                              in_rdata_i,
    input  code_t                              trk_rdata_i,
    input  code_t                              acd_rdata_i,
    input  code_t                              menu_rdata_i,
    input  code_t                              ro_rdata_i,
    input  code_t                              pu_rdata_i,
    input  code_t                              l2_rdata_i,
    input  code_t                              cal_rdata_i,
    // Quiet flags and datapath errors
    input  logic                               menu_busy_i,
    input  logic                               ro_window_i,
    input  logic                               map_derr_i,
    input  logic                               table_derr_i,
    input  unit_upsets_t                       upsets_i,
    output logic                               block_o,
    output logic                               hold_o,
    output epoch_t                             epoch_o,
    // Register block
    input  img_access_t                        img_req_i,
    output logic                               img_ack_o,
    output logic                               img_err_o,
    output logic         [      DataWidth-1:0] img_rdata_o,
    input  logic                               cmd_valid_i,
    input  logic         [      DataWidth-1:0] cmd_i,
    input  logic                               key_valid_i,
    input  logic         [      DataWidth-1:0] key_i,
    input  logic         [      DataWidth-1:0] crc_expected_i,
    input  logic         [     BoundWidth-1:0] bound_i,
    input  logic                               scrub_enable_i,
    input  logic                               inj_start_i,
    input  logic         [      DataWidth-1:0] inj_data_i,
    input  logic         [     CheckWidth-1:0] inj_check_i,
    input  img_addr_t                          inj_addr_i,
    input  img_sel_e                           inj_img_i,
    input  copy_mask_t                         inj_copies_i,
    output logic                               inj_busy_o,
    output logic         [      DataWidth-1:0] status_o,
    output logic         [      DataWidth-1:0] last_crc_o,
    output logic         [      DataWidth-1:0] scrub_status_o,
    output upset_flags_t                       upset_flags_o,
    output logic         [UpsetCountWidth-1:0] upset_count_o,
    output logic         [      NumCfgIrq-1:0] irq_o,
    // Mask proposals of the rate monitor
    input  logic                               prop_valid_i,
    input  logic         [   ChannelWidth-1:0] prop_channel_i,
    output logic                               prop_ready_o,
    output logic                               lock_o
);

  localparam int unsigned IndexWidth = $clog2(NumEccWords);
  localparam int unsigned RspStages = CfgReadLatency + 1;
  localparam int unsigned BitWidth = $clog2(DataWidth);

  // Owner and purpose of a bus operation
  typedef struct packed {
    logic                  apb;
    logic                  inj;
    logic                  prop;
    logic                  walk;
    logic                  scrub;
    logic                  scrub_wb;
    logic                  ecc;
    logic                  last;
    img_sel_e              img;
    logic [IndexWidth-1:0] index;
  } tag_t;

  // A decoded answer, held for one tick before its users
  typedef struct packed {
    logic                  walk;
    logic                  scrub;
    logic                  last;
    img_sel_e              img;
    logic [IndexWidth-1:0] index;
    logic                  single_err;
    logic                  double_err;
    logic [DataWidth-1:0]  data;
  } word_t;

  typedef enum logic [1:0] {
    InjIdle  = 2'd0,
    InjRead  = 2'd1,
    InjWait  = 2'd2,
    InjWrite = 2'd3
  } inj_state_e;

  typedef enum logic [1:0] {
    PropIdle  = 2'd0,
    PropRead  = 2'd1,
    PropWait  = 2'd2,
    PropWrite = 2'd3
  } prop_state_e;

  // Control
  logic walk_req, walk_last, walk_issue, walk_start, walk_flush;
  img_sel_e walk_img;
  img_addr_t walk_addr;
  logic walk_rsp_valid;
  logic [DataWidth-1:0] crc_q, crc_d, crc_next;
  logic commit, restore, switch_now, locked;
  logic scrub_active_double, scrub_lastgood_double;
  logic rsp_single, rsp_double;
  tag_t rtag_q;
  word_t word_q, word_d;

  logic [IrqFallback:0] ctrl_irq;
  logic ctrl_upset;

  inj_state_e inj_state_q, inj_state_d;

  vt_cfg_ctrl u_ctrl (
      .clk_i,
      .rst_ni,
      .cmd_valid_i,
      .cmd_i,
      .key_valid_i,
      .key_i,
      .crc_expected_i,
      .bound_i,
      .menu_busy_i,
      .ro_window_i,
      .map_derr_i,
      .table_derr_i,
      .scrub_active_double_i(scrub_active_double),
      .scrub_lastgood_double_i(scrub_lastgood_double),
      .inj_busy_i(inj_state_q != InjIdle),
      .walk_req_o(walk_req),
      .walk_img_o(walk_img),
      .walk_addr_o(walk_addr),
      .walk_last_o(walk_last),
      .walk_issue_i(walk_issue),
      .walk_start_o(walk_start),
      .walk_flush_o(walk_flush),
      .walk_rsp_valid_i(walk_rsp_valid),
      .walk_rsp_last_i(rtag_q.last),
      .walk_rsp_double_i(rsp_double),
      .arm_rsp_valid_i(word_q.walk),
      .arm_rsp_last_i(word_q.last),
      .arm_rsp_double_i(word_q.double_err),
      .walk_crc_i(crc_q),
      .commit_o(commit),
      .restore_o(restore),
      .block_o,
      .hold_o,
      .locked_o(locked),
      .epoch_o,
      .status_o,
      .last_crc_o,
      .irq_o(ctrl_irq),
      .upset_o(ctrl_upset)
  );


  assign switch_now = commit || restore;

  // Merge the unit answers and decode the returned word
  code_t rsp_d, rsp_q;
  logic [DataWidth-1:0] dec_data, rsp_data;
  logic dec_single, dec_double;
  code_t fixed_code;

  assign rsp_d = in_rdata_i | trk_rdata_i | acd_rdata_i | menu_rdata_i | ro_rdata_i | pu_rdata_i |
      l2_rdata_i | cal_rdata_i;

  vt_secded_dec u_rsp_dec (
      .code_i  (rsp_q),
      .data_o  (dec_data),
      .single_o(dec_single),
      .double_o(dec_double)
  );

  assign rsp_data   = rtag_q.ecc ? dec_data : rsp_q[DataWidth-1:0];
  assign rsp_single = rtag_q.ecc && dec_single;
  assign rsp_double = rtag_q.ecc && dec_double;

  // Recode the held word for a scrubber correction
  vt_secded_enc u_fix_enc (
      .data_i(word_q.data),
      .code_o(fixed_code)
  );

  // Encode staging writes
  code_t apb_code;
  code_t apb_wdata;

  vt_secded_enc u_apb_enc (
      .data_i(img_req_i.wdata),
      .code_o(apb_code)
  );

  assign apb_wdata = img_is_ecc(img_req_i.addr) ? apb_code : code_t'(img_req_i.wdata);

  // Scrubber
  logic scrub_req, scrub_write, scrub_issue, scrub_landed, scrub_flush, scrub_drop_younger;
  logic scrub_fix;
  img_sel_e scrub_img;
  img_addr_t scrub_addr;
  logic [IndexWidth-1:0] scrub_index;
  code_t scrub_wdata;
  logic [15:0] scrub_fixed_count, scrub_failed_count;
  logic scrub_rsp_valid;

  vt_cfg_scrub u_scrub (
      .clk_i,
      .rst_ni,
      .enable_i(scrub_enable_i),
      .hold_off_i(inj_state_q != InjIdle || inj_start_i),
      .flush_i(scrub_flush),
      .req_o(scrub_req),
      .write_o(scrub_write),
      .img_o(scrub_img),
      .addr_o(scrub_addr),
      .index_o(scrub_index),
      .wdata_o(scrub_wdata),
      .issue_i(scrub_issue),
      .landed_i(scrub_landed),
      .rsp_valid_i(scrub_rsp_valid),
      .rsp_img_i(word_q.img),
      .rsp_index_i(word_q.index),
      .rsp_single_i(word_q.single_err),
      .rsp_double_i(word_q.double_err),
      .rsp_fixed_i(fixed_code),
      .drop_younger_o(scrub_drop_younger),
      .active_double_o(scrub_active_double),
      .lastgood_double_o(scrub_lastgood_double),
      .fix_o(scrub_fix),
      .fixed_count_o(scrub_fixed_count),
      .failed_count_o(scrub_failed_count)
  );

  // Injection
  // A switch between the injection's read and its write restarts the read, so the flipped word
  // always comes from the image that is active when it lands.
  logic inj_restart;
  img_sel_e inj_img_q;
  img_addr_t inj_addr_q;
  code_t inj_mask_q;
  copy_mask_t inj_copies_q;
  logic inj_rsp_valid;

  assign inj_restart = switch_now && inj_img_q != ImgStaging &&
                       inj_state_q inside {InjWait, InjWrite};
  assign inj_rsp_valid = rtag_q.inj && !inj_restart;

  // Mask proposals
  // A proposal sets its mask bit by a read-modify-write of the staging word. Any other staging
  // write to that word between the read and the write replaces the held word, so both changes
  // survive. Nothing is issued while staging is locked or an injection runs.
  prop_state_e prop_state_q, prop_state_d;
  img_addr_t prop_addr_q;
  logic [BitWidth-1:0] prop_lane_q;
  logic [DataWidth-1:0] prop_data_q, prop_data_d;
  logic prop_fresh_q, prop_fresh_d;
  logic prop_take, prop_quiet, prop_answer, prop_snoop;
  logic prop_read_req, prop_write_req, prop_read_go, prop_write_go;
  logic [DataWidth-1:0] prop_word, prop_wdata;

  // Arbitrate the bus: APB and injection, then the walks, then proposals, then the scrubber
  logic apb_busy_q, apb_busy_d;
  logic apb_go, apb_read_go, apb_write_go, apb_write_refused;
  logic inj_read_go, inj_write_go, host_go;
  cfg_bus_t cfg_q, cfg_d;
  tag_t tag_d;

  assign apb_go = img_req_i.req && !apb_busy_q && inj_state_q == InjIdle && !inj_start_i;
  assign apb_read_go = apb_go && !img_req_i.write;
  assign apb_write_go = apb_go && img_req_i.write;
  assign apb_write_refused = locked || img_req_i.img != ImgStaging || !img_is_defined(
      img_req_i.addr
  );
  assign inj_read_go = inj_start_i || inj_state_q == InjRead;
  assign inj_write_go = inj_state_q == InjWait && inj_rsp_valid;
  // Count every APB image access, refused or not, because the multiplexer gives it the tick
  assign host_go = apb_go || inj_read_go || inj_write_go;
  assign walk_issue = walk_req && !host_go;
  assign prop_read_go = prop_read_req && !host_go && !walk_req;
  assign prop_write_go = prop_write_req && !host_go && !walk_req;
  assign scrub_issue = scrub_req && !host_go && !walk_req && !prop_read_req && !prop_write_req &&
                       !scrub_flush && !scrub_drop_younger;

  always_comb begin
    cfg_d = '0;
    cfg_d.copies = AllCopies;
    tag_d = '0;
    if (apb_read_go) begin
      cfg_d.rd   = 1'b1;
      cfg_d.img  = img_req_i.img;
      cfg_d.addr = img_req_i.addr;
      tag_d.apb  = 1'b1;
    end else if (apb_write_go) begin
      cfg_d.wr = !apb_write_refused;
      cfg_d.img = img_req_i.img;
      cfg_d.addr = img_req_i.addr;
      cfg_d.wdata = apb_wdata;
    end else if (inj_start_i) begin
      cfg_d.rd   = 1'b1;
      cfg_d.img  = inj_img_i;
      cfg_d.addr = inj_addr_i;
      tag_d.inj  = 1'b1;
    end else if (inj_read_go) begin
      cfg_d.rd   = 1'b1;
      cfg_d.img  = inj_img_q;
      cfg_d.addr = inj_addr_q;
      tag_d.inj  = 1'b1;
    end else if (inj_write_go) begin
      cfg_d.wr = 1'b1;
      cfg_d.img = inj_img_q;
      cfg_d.addr = inj_addr_q;
      cfg_d.wdata = rsp_q ^ inj_mask_q;
      cfg_d.copies = inj_copies_q;
    end else if (walk_issue) begin
      cfg_d.rd   = 1'b1;
      cfg_d.img  = walk_img;
      cfg_d.addr = walk_addr;
      tag_d.walk = 1'b1;
      tag_d.ecc  = img_is_ecc(walk_addr);
      tag_d.last = walk_last;
    end else if (prop_read_go) begin
      cfg_d.rd   = 1'b1;
      cfg_d.img  = ImgStaging;
      cfg_d.addr = prop_addr_q;
      tag_d.prop = 1'b1;
    end else if (prop_write_go) begin
      cfg_d.wr = 1'b1;
      cfg_d.img = ImgStaging;
      cfg_d.addr = prop_addr_q;
      cfg_d.wdata = code_t'(prop_wdata);
    end else if (scrub_issue) begin
      cfg_d.rd = !scrub_write;
      cfg_d.wr = scrub_write;
      cfg_d.img = scrub_img;
      cfg_d.addr = scrub_addr;
      cfg_d.wdata = scrub_wdata;
      tag_d.scrub = !scrub_write;
      tag_d.scrub_wb = scrub_write;
      tag_d.ecc = 1'b1;
    end
    tag_d.img   = cfg_d.img;
    tag_d.index = scrub_index;
  end

  // Track operations until their answer returns
  // Flushes clear the operation entering the pipeline as well as those in flight.
  tag_t [RspStages-1:0] tag_q;
  tag_t [RspStages-1:0] tag_next;
  tag_t rtag_d;
  logic inj_flush;

  assign scrub_flush = switch_now || inj_start_i;
  assign inj_flush   = inj_restart;

  always_comb begin
    tag_next[0] = tag_d;
    for (int unsigned stage = 1; stage < RspStages; stage++) begin
      tag_next[stage] = tag_q[stage-1];
    end
    rtag_d = tag_q[RspStages-1];
    for (int unsigned stage = 0; stage < RspStages; stage++) begin
      if (walk_flush) tag_next[stage].walk = 1'b0;
      if (scrub_flush || scrub_drop_younger) tag_next[stage].scrub = 1'b0;
      if (inj_flush) tag_next[stage].inj = 1'b0;
    end
    if (walk_flush) rtag_d.walk = 1'b0;
    if (scrub_flush || scrub_drop_younger) rtag_d.scrub = 1'b0;
    if (inj_flush) rtag_d.inj = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
      cfg_q.copies <= AllCopies;
      tag_q <= '0;
      rtag_q <= '0;
      rsp_q <= '0;
    end else begin
      cfg_q  <= cfg_d;
      tag_q  <= tag_next;
      rtag_q <= rtag_d;
      rsp_q  <= rsp_d;
    end
  end

  // Drive the bus
  // A write into active or last-good is dropped on a switch tick, so an old word never lands in
  // the image that the switch fills.
  always_comb begin
    cfg_o = cfg_q;
    cfg_o.wr = cfg_q.wr && !(switch_now && cfg_q.img != ImgStaging);
    cfg_o.commit = commit;
    cfg_o.restore = restore;
  end

  // Route the answers
  assign walk_rsp_valid = rtag_q.walk;
  assign scrub_rsp_valid = word_q.scrub && !switch_now;
  assign scrub_landed = tag_q[0].scrub_wb && !switch_now;

  // Hold the decoded word of an arm walk or scrubber read
  // The decode and the users of the word sit in separate ticks, so the arm walk's CRC update
  // and the scrubber take the word one tick after its answer. The flushes clear the held word
  // like the operations in flight.
  always_comb begin
    word_d = word_q;
    word_d.walk = rtag_q.walk && rtag_q.img == ImgStaging && !walk_flush;
    word_d.scrub = rtag_q.scrub && !scrub_flush && !scrub_drop_younger;
    if (rtag_q.walk || rtag_q.scrub) begin
      word_d.last       = rtag_q.last;
      word_d.img        = rtag_q.img;
      word_d.index      = rtag_q.index;
      word_d.single_err = rsp_single;
      word_d.double_err = rsp_double;
      word_d.data       = rsp_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
    end else begin
      word_q <= word_d;
    end
  end

  // Accumulate the arm CRC
  vt_cfg_crc u_crc (
      .crc_i (crc_q),
      .data_i(word_q.data),
      .crc_o (crc_next)
  );

  always_comb begin
    crc_d = crc_q;
    if (walk_start) begin
      crc_d = '1;
    end else if (word_q.walk && !walk_flush) begin
      crc_d = crc_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= '1;
    end else begin
      crc_q <= crc_d;
    end
  end

  // APB image accesses
  logic write_ack_q, write_err_q;

  always_comb begin
    apb_busy_d = apb_busy_q;
    if (apb_go) begin
      apb_busy_d = 1'b1;
    end else if (img_ack_o) begin
      apb_busy_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_busy_q  <= 1'b0;
      write_ack_q <= 1'b0;
      write_err_q <= 1'b0;
    end else begin
      apb_busy_q  <= apb_busy_d;
      write_ack_q <= apb_write_go;
      write_err_q <= apb_write_go && apb_write_refused;
    end
  end

  assign img_ack_o   = write_ack_q || rtag_q.apb;
  assign img_err_o   = write_err_q;
  assign img_rdata_o = rtag_q.apb ? rsp_q[DataWidth-1:0] : '0;

  // Injection sequence
  always_comb begin
    inj_state_d = inj_state_q;
    unique case (inj_state_q)
      InjIdle:  if (inj_start_i) inj_state_d = InjWait;
      InjRead:  inj_state_d = InjWait;
      InjWait:  if (inj_write_go) inj_state_d = InjWrite;
      InjWrite: inj_state_d = InjIdle;
      default:  inj_state_d = InjIdle;
    endcase
    if (inj_restart) begin
      inj_state_d = InjRead;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_state_q <= InjIdle;
      inj_img_q <= ImgStaging;
      inj_addr_q <= '0;
      inj_mask_q <= '0;
      inj_copies_q <= AllCopies;
    end else begin
      inj_state_q <= inj_state_d;
      if (inj_start_i) begin
        inj_img_q <= inj_img_i;
        inj_addr_q <= inj_addr_i;
        inj_mask_q <= img_is_ecc(inj_addr_i) ? {inj_check_i, inj_data_i} : code_t'(inj_data_i);
        inj_copies_q <= (inj_copies_i == '0) ? AllCopies : inj_copies_i;
      end
    end
  end

  assign inj_busy_o = inj_state_q != InjIdle;

  // Take one proposal at a time
  assign prop_ready_o = prop_state_q == PropIdle;
  assign prop_take = prop_valid_i && prop_ready_o;

  // Request the bus for the read, then for the write
  assign prop_quiet = !locked && inj_state_q == InjIdle && !inj_start_i;
  assign prop_answer = rtag_q.prop;
  assign prop_read_req = prop_quiet && prop_state_q == PropRead;
  assign prop_write_req = prop_quiet &&
                          (prop_state_q == PropWrite || (prop_state_q == PropWait && prop_answer));
  assign prop_word = (prop_state_q == PropWait && !prop_fresh_q) ? rsp_q[DataWidth-1:0] :
      prop_data_q;

  always_comb begin
    prop_wdata = prop_word;
    prop_wdata[prop_lane_q] = 1'b1;
  end

  // Watch the other staging writes to the held word
  // A write that loads one copy leaves the vote, and so the word, as it was read.
  logic vote_written;

  assign vote_written = copies_decide_vote(cfg_d.copies);
  assign prop_snoop = cfg_d.wr && cfg_d.img == ImgStaging && cfg_d.addr == prop_addr_q &&
                      vote_written && !prop_write_go && prop_state_q inside {PropWait, PropWrite};

  // Step the read-modify-write
  always_comb begin
    prop_state_d = prop_state_q;
    prop_data_d  = prop_data_q;
    prop_fresh_d = prop_fresh_q;
    unique case (prop_state_q)
      PropIdle:  if (prop_take) prop_state_d = PropRead;
      PropRead: begin
        if (prop_read_go) begin
          prop_state_d = PropWait;
          prop_fresh_d = 1'b0;
        end
      end
      PropWait: begin
        if (prop_answer) begin
          prop_state_d = prop_write_go ? PropIdle : PropWrite;
          prop_data_d  = prop_word;
        end
      end
      PropWrite: if (prop_write_go) prop_state_d = PropIdle;
      default:   prop_state_d = PropIdle;
    endcase
    if (prop_snoop) begin
      prop_data_d  = cfg_d.wdata[DataWidth-1:0];
      prop_fresh_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prop_state_q <= PropIdle;
      prop_addr_q  <= ImgMaskBase;
      prop_lane_q  <= '0;
      prop_data_q  <= '0;
      prop_fresh_q <= 1'b0;
    end else begin
      prop_state_q <= prop_state_d;
      prop_data_q  <= prop_data_d;
      prop_fresh_q <= prop_fresh_d;
      if (prop_take) begin
        prop_addr_q <= ImgMaskBase + img_addr_t'(prop_channel_i[ChannelWidth-1:BitWidth]);
        prop_lane_q <= prop_channel_i[BitWidth-1:0];
      end
    end
  end

  assign lock_o = locked;

  // Gather the upset flags of the units and of the own cells
  // The units register their flags once, and so does the control, so every flag here is one
  // tick behind the copies and the gathered set two ticks.
  localparam int unsigned UpsetCountMax = (1 << UpsetCountWidth) - 1;
  localparam int unsigned RiseWidth = $clog2(NumUpsetFlags + 1);
  localparam int unsigned SumWidth = UpsetCountWidth + 1;

  upset_flags_t flags_q, flags_prev_q, flags_rise;
  logic [RiseWidth-1:0] rise_count;
  logic [ SumWidth-1:0] count_sum;
  logic [UpsetCountWidth-1:0] count_q, count_d;
  logic upset_irq_q;

  assign flags_rise = flags_q & ~flags_prev_q;
  assign rise_count = RiseWidth'($countones(flags_rise));

  // Count the rises, saturating
  assign count_sum = {1'b0, count_q} + SumWidth'(rise_count);
  assign count_d = count_sum[UpsetCountWidth] ? '1 : count_sum[UpsetCountWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q      <= '0;
      flags_prev_q <= '0;
      count_q      <= '0;
      upset_irq_q  <= 1'b0;
    end else begin
      flags_q      <= {ctrl_upset, upsets_i};
      flags_prev_q <= flags_q;
      count_q      <= count_d;
      upset_irq_q  <= flags_rise != '0;
    end
  end

  assign upset_flags_o = flags_q;
  assign upset_count_o = count_q;

  // Split the rises by image for the cover points
  img_flags_t image_rise;

  always_comb begin
    image_rise = '0;
    for (int unsigned unit = 0; unit < NumUpsetUnits; unit++) begin
      image_rise |= flags_rise[NumImages*unit+:NumImages];
    end
  end

  // Status and interrupts
  assign scrub_status_o = {scrub_failed_count, scrub_fixed_count};

  always_comb begin
    irq_o = NumCfgIrq'(ctrl_irq);
    irq_o[IrqScrubFix] = scrub_fix;
    irq_o[IrqUpset] = upset_irq_q;
  end

  // Bus and handshake invariants
  `VT_ASSERT(OneOperation, !(cfg_o.rd && cfg_o.wr))
  `VT_ASSERT(NoImageWriteOnSwitch,
             (cfg_o.commit || cfg_o.restore) |-> !(cfg_o.wr && cfg_o.img != ImgStaging))
  `VT_ASSERT(StagingWriteOnlyUnlocked,
             (cfg_d.wr && cfg_d.img == ImgStaging && tag_d == '0 && apb_write_go) |-> !locked)
  `VT_ASSERT(AckWhileBusy, img_ack_o |-> apb_busy_q)
  `VT_ASSERT(AckIsPulse, img_ack_o |=> !img_ack_o)
  `VT_ASSERT(RequestHeldUntilAck, (apb_busy_q && !img_ack_o) |-> img_req_i.req)
  `VT_ASSERT(InjectionStartsIdle, inj_start_i |-> (inj_state_q == InjIdle && !apb_busy_q))
  `VT_ASSERT(WriteBackUnanswered, rtag_q.scrub_wb |-> !rtag_q.scrub)
  `VT_ASSERT(OneResultOwner, $onehot0({rtag_q.apb, rtag_q.inj, rtag_q.prop, rtag_q.walk,
                                       rtag_q.scrub}))
  `VT_ASSERT(ReadTagged, cfg_q.rd |-> $onehot0({tag_q[0].apb, tag_q[0].inj, tag_q[0].prop,
                                                tag_q[0].walk, tag_q[0].scrub}))
  `VT_ASSERT_INIT(ChannelSpansWords, ChannelWidth > BitWidth)
  `VT_ASSERT(ProposalInRange, prop_valid_i |-> 32'(prop_channel_i) < NumLines)
  `VT_ASSERT(ProposalWritesUnlocked, prop_write_go |-> !locked)
  `VT_ASSERT(ProposalTargetsMask, (prop_read_go || prop_write_go) |-> img_in_range(
                                  prop_addr_q, ImgMaskBase, NumMaskWords))
  `VT_ASSERT(ProposalAnswerAwaited, prop_answer |-> prop_state_q == PropWait)
  `VT_ASSERT(WalkIssueOnBus, walk_issue |-> tag_d.walk)
  `VT_ASSERT(ProposalReadOnBus, prop_read_go |-> tag_d.prop)
  `VT_ASSERT(ProposalWriteOnBus,
             prop_write_go |-> (cfg_d.wr && cfg_d.img == ImgStaging && cfg_d.addr == prop_addr_q))
  `VT_ASSERT(ScrubIssueOnBus, scrub_issue |-> (tag_d.scrub || tag_d.scrub_wb))
  `VT_ASSERT(InjectionReadOnBus, inj_read_go |-> tag_d.inj)
  `VT_ASSERT(InjectionWriteOnBus, inj_write_go |-> cfg_d.wr)
  `VT_ASSERT(KnownBus, !$isunknown({cfg_o.rd, cfg_o.wr, cfg_o.commit, cfg_o.restore}))
  `VT_ASSERT(HeldWalkWordWhileArming, word_q.walk |-> status_o[1])
  `VT_ASSERT(HeldWalkWordFlushed, walk_flush |=> !word_q.walk)
  `VT_ASSERT(HeldScrubWordFlushed, (scrub_flush || scrub_drop_younger) |=> !word_q.scrub)
  `VT_ASSERT(HeldWordOneOwner, !(word_q.walk && word_q.scrub))
  `VT_ASSERT(UpsetCountNeverFalls, count_d >= count_q)
  `VT_ASSERT(UpsetCountSaturates, 32'(count_q) == UpsetCountMax |-> count_d == count_q)
  `VT_ASSERT(UpsetCountOnRise, count_d != count_q |-> flags_rise != '0)
  `VT_ASSERT(UpsetIrqOnRise, upset_irq_q == $past(flags_rise != '0))
  `VT_COVER(StagingUpsetRose, image_rise[ImgStaging])
  `VT_COVER(ActiveUpsetRose, image_rise[ImgActive])
  `VT_COVER(LastGoodUpsetRose, image_rise[ImgLastGood])
  `VT_COVER(ControlUpsetRose, flags_rise[NumUpsetFlags-1])
  `VT_COVER(UpsetsRoseTogether, rise_count >= 2)
  `VT_COVER(UpsetRoseAtMax, 32'(count_q) == UpsetCountMax && flags_rise != '0)
  `VT_COVER(ScrubFix, scrub_fix)
  `VT_COVER(ScrubDroppedBySwitch, switch_now && (tag_q[0].scrub_wb || rtag_q.scrub || word_q.scrub))
  `VT_COVER(InjectionRestarted, inj_restart)
  `VT_COVER(HeldWalkWordDropped, walk_flush && word_q.walk)
  `VT_COVER(ProposalTakenWhileLocked, prop_take && locked)
  `VT_COVER(ProposalWordReplaced, prop_snoop)
  `VT_COVER(ProposalWriteOnAnswer, prop_write_go && prop_state_q == PropWait)

endmodule

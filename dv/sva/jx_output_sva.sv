// ============================================================================
// jx_output_sva.sv : output buffer, resequencer and credit checks
// ============================================================================

`include "jx_defs.vh"

module jx_output_sva (
    input wire                         clk,
    input wire                         rst,
    input wire [      `JX_PHASE_W-1:0] sc_phase,
    input wire                         in_valid,
    input wire                         in_class,
    input wire                         dl_valid_sel,
    input wire                         dl_class_sel,
    input wire                         eg_req,
    input wire                         eg_req_class,
    input wire [                  1:0] eg_avail,
    input wire                         eg_word_valid,
    input wire [                  3:0] bank_wr,
    input wire [                  3:0] bank_rd,
    input wire [                  3:0] bank_wr_slot,
    input wire                         alloc,
    input wire                         free_any,
    input wire                         list_uncorr,
    input wire [`JX_INJ_OB_ARRAYS-1:0] inj_arm,
    input wire                         rd_check,
    input wire                         rd_corr,
    input wire                         rd_uncorr,
    input wire                         list_check,
    input wire                         list_corr,
    input wire                         list_broken,
    input wire                         evt_ecc_corr,
    input wire                         evt_ecc_uncorr,
    input wire                         evt_fatal,
    input wire                         evt_list_broken,
    input wire                         file_free,
    input wire                         read_free,
    input wire                         file_hold,
    input wire                         token_free,
    input wire [        `JX_CELLS-1:0] tag_valid,
    input wire [       `JX_CELL_W-1:0] slot_cur,
    input wire                         release_fire,
    input wire                         file_inorder,
    input wire                         fire_any,
    input wire [   `JX_CELL_CNT_W-1:0] count_high,
    input wire [   `JX_CELL_CNT_W-1:0] count_low
);

  // An uncorrectable link or free-list entry is fatal and leaves the lists
  // untrusted until the next reset, so slot checks stop there
  logic broken_reg;

  always_ff @(posedge clk) begin
    if (rst) broken_reg <= 1'b0;
    else if (list_uncorr) broken_reg <= 1'b1;
  end

  wire broken = broken_reg || list_uncorr;

  // ==========================================================================
  // Banks
  // ==========================================================================
  genvar gb;
  generate
    for (gb = 0; gb < 4; gb = gb + 1) begin : g_bank
      a_bank_single :
      assert property (@(posedge clk) disable iff (rst) !(bank_wr[gb] && bank_rd[gb]));

      // The registered address select names the slot of every write and
      // the read slot of every read
      a_bank_write_addr :
      assert property (@(posedge clk) disable iff (rst) bank_wr[gb] |-> bank_wr_slot[gb]);

      a_bank_read_addr :
      assert property (@(posedge clk) disable iff (rst) bank_rd[gb] |-> !bank_wr_slot[gb]);
    end
  endgenerate

  a_read_phase :
  assert property (@(posedge clk) disable iff (rst) eg_word_valid |-> sc_phase >= 3'd2 && sc_phase <= 3'd5);

  // ==========================================================================
  // Slots and credits
  // ==========================================================================
  // The matcher holds a credit for every copy in flight, so a slot is free
  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst || broken) alloc |-> free_any);

  a_one_free :
  assert property (@(posedge clk) disable iff (rst)
      !(file_free && read_free) && !(file_free && token_free) && !(read_free && token_free));

  a_queue_bound :
  assert property (@(posedge clk) disable iff (rst || broken)
      count_high <= `JX_CELLS && count_low <= `JX_CELLS && count_high + count_low <= `JX_CELLS);

  // Tag t belongs to slot t, so a new tag never lands on a live one
  a_tag_room :
  assert property (@(posedge clk) disable iff (rst || broken) file_hold |-> !tag_valid[slot_cur]);

  // ==========================================================================
  // Delivery and egress requests
  // ==========================================================================
  a_desc_present :
  assert property (@(posedge clk) disable iff (rst)
      in_valid && sc_phase >= 3'd1 && sc_phase <= 3'd5 |-> dl_valid_sel);

  a_desc_class :
  assert property (@(posedge clk) disable iff (rst)
      in_valid && dl_valid_sel && sc_phase == 3'd1 |-> dl_class_sel == in_class);

  a_req_avail :
  assert property (@(posedge clk) disable iff (rst) eg_req |-> sc_phase == 3'd5 && eg_avail[eg_req_class]);

  // One writer of expected numbers and class queues per cycle
  a_one_step :
  assert property (@(posedge clk) disable iff (rst) !(release_fire && file_inorder));

  // ==========================================================================
  // ECC
  // ==========================================================================
  // One check per cycle keeps every error a separate event
  a_checks_apart :
  assert property (@(posedge clk) disable iff (rst) !(rd_check && list_check));

  // Every check gives its event exactly two cycles later
  logic [1:0] settle_reg;

  always_ff @(posedge clk) begin
    if (rst) settle_reg <= 2'd0;
    else if (settle_reg != 2'd2) settle_reg <= settle_reg + 2'd1;
  end

  wire settled = (settle_reg == 2'd2);
  wire found_corr = (rd_check && rd_corr) || list_corr;
  wire found_uncorr = (rd_check && rd_uncorr) || list_uncorr;

  a_corr_event :
  assert property (@(posedge clk) disable iff (rst) settled |-> evt_ecc_corr == $past(found_corr, 2));

  a_uncorr_event :
  assert property (@(posedge clk) disable iff (rst) settled |-> evt_ecc_uncorr == $past(found_uncorr, 2));

  a_fatal_event :
  assert property (@(posedge clk) disable iff (rst) settled |-> evt_fatal == $past(list_uncorr || list_broken, 2));

  a_broken_event :
  assert property (@(posedge clk) disable iff (rst) settled |-> evt_list_broken == $past(list_broken, 2));

  // The output buffer has no descriptor array
  a_no_desc_arm :
  assert property (@(posedge clk) disable iff (rst) !inj_arm[`JX_INJ_DESC]);

  c_chain :
  cover property (@(posedge clk) disable iff (rst) release_fire ##1 release_fire);

  c_loss :
  cover property (@(posedge clk) disable iff (rst) fire_any);

  c_token_release :
  cover property (@(posedge clk) disable iff (rst) token_free);

  c_full :
  cover property (@(posedge clk) disable iff (rst) !free_any);

endmodule

bind jx_output jx_output_sva u_sva (
    .clk            (clk),
    .rst            (rst),
    .sc_phase       (sc_phase),
    .in_valid       (in_valid),
    .in_class       (in_class),
    .dl_valid_sel   (dl_valid_sel),
    .dl_class_sel   (mb_dl_class[in_src]),
    .eg_req         (eg_req),
    .eg_req_class   (eg_req_class),
    .eg_avail       (eg_avail),
    .eg_word_valid  (eg_word_valid),
    .bank_wr        (bank_wr),
    .bank_rd        (bank_rd),
    .bank_wr_slot   (bank_wr_slot_reg),
    .alloc          (alloc),
    .free_any       (alloc_ready),
    .list_uncorr    (list_uncorr),
    .inj_arm        (inj_arm),
    .rd_check       (rd_pipe_valid_reg),
    .rd_corr        (rd_corr),
    .rd_uncorr      (rd_uncorr),
    .list_check     (u_list.link_check_valid || u_list.free_check_valid),
    .list_corr      (list_corr),
    .list_broken    ((alloc && !alloc_ready) || (eg_req && !pop_en)),
    .evt_ecc_corr   (evt_ecc_corr),
    .evt_ecc_uncorr (evt_ecc_uncorr),
    .evt_fatal      (evt_fatal),
    .evt_list_broken(evt_list_broken),
    .file_free      (file_free),
    .read_free      (read_free),
    .file_hold      (file_hold),
    .token_free     (token_free),
    .tag_valid      (tag_valid_reg),
    .slot_cur       (slot_cur_reg),
    .release_fire   (release_fire),
    .file_inorder   (file_inorder),
    .fire_any       (fire_any),
    .count_high     (u_list.count_reg[0]),
    .count_low      (u_list.count_reg[1])
);

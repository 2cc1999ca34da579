// ============================================================================
// tb_output_list.sv : directed test of the output buffer lists and their ECC
// ============================================================================

`include "jx_defs.vh"

module tb_output_list;

  localparam integer CELLS = `JX_CELLS;
  localparam integer CW = `JX_CELL_W;
  localparam integer SCS = 420;
  // Injections, each armed in phase 0 of its SC
  localparam integer SC_FREE_SINGLE = 150;
  localparam integer SC_LINK_SINGLE = 160;
  localparam integer SC_LINK_DOUBLE = 300;

  reg           clk = 1'b0;
  reg           rst = 1'b1;
  reg  [   2:0] phase = 3'd0;
  reg           alloc = 1'b0;
  reg           free_valid = 1'b0;
  reg  [CW-1:0] free_slot = {CW{1'b0}};
  reg           app_valid = 1'b0;
  reg  [CW-1:0] app_slot = {CW{1'b0}};
  reg           eg_req = 1'b0;
  reg           inj_link = 1'b0;
  reg           inj_free = 1'b0;
  reg  [   7:0] pattern = 8'h01;
  wire          alloc_ready;
  wire [CW-1:0] alloc_slot;
  wire          pop_valid;
  wire [CW-1:0] pop_slot;
  wire [   1:0] avail;
  wire          link_write;
  wire          ecc_corr;
  wire          ecc_uncorr;

  jx_output_list u_dut (
      .clk           (clk),
      .rst           (rst),
      .sc_phase      (phase),
      .alloc         (alloc),
      .alloc_ready   (alloc_ready),
      .alloc_slot    (alloc_slot),
      .free_valid    (free_valid),
      .free_slot     (free_slot),
      .app_valid     (app_valid),
      .app_class     (1'b0),
      .app_slot      (app_slot),
      .eg_req        (eg_req),
      .eg_req_class  (1'b0),
      .pop_valid     (pop_valid),
      .pop_slot      (pop_slot),
      .queue_avail   (avail),
      .inj_link_armed(inj_link),
      .inj_free_armed(inj_free),
      .inj_pattern   (pattern),
      .link_write    (link_write),
      .ecc_corr      (ecc_corr),
      .ecc_uncorr    (ecc_uncorr)
  );

  always #5 clk = ~clk;

  // ==========================================================================
  // Expected lists
  // ==========================================================================
  integer          corr_count = 0;
  integer          uncorr_count = 0;
  integer          pops = 0;
  integer          handed = 0;
  integer          fatal_sc = -1;
  integer          corr_at_fatal = 0;
  reg              broken = 1'b0;
  reg              free_due = 1'b0;
  reg     [CW-1:0] free_next = {CW{1'b0}};
  reg     [CW-1:0] slot;
  reg     [CW-1:0] queue                  [$];
  reg     [CW-1:0] ring                   [$];

  always @(posedge clk) begin
    if (!rst) begin
      corr_count   <= corr_count + ecc_corr;
      uncorr_count <= uncorr_count + ecc_uncorr;
    end
  end

  // One cell per SC: allocated in phase 0, appended in phase 5, popped in
  // phase 5 of a later SC and freed in phase 4 of the SC after its pop. The
  // queue grows in the first 250 SCs and then holds its length.
  integer sc;
  integer p;
  initial begin
    repeat (4) @(negedge clk);
    rst = 1'b0;
    for (sc = 0; sc < SCS; sc = sc + 1) begin
      for (p = 0; p < 6; p = p + 1) begin
        phase      = p[2:0];
        alloc      = (p == 0);
        free_valid = 1'b0;
        app_valid  = 1'b0;
        eg_req     = 1'b0;

        if (p == 0 && sc == SC_FREE_SINGLE) begin
          inj_free = 1'b1;
          pattern  = 8'h04;
        end
        if (p == 0 && sc == SC_LINK_SINGLE) begin
          inj_link = 1'b1;
          pattern  = 8'h10;
        end
        if (p == 0 && sc == SC_LINK_DOUBLE) begin
          inj_link = 1'b1;
          pattern  = 8'h0C;
        end

        // Allocation, counter first and then the ring in order of return
        if (p == 0) begin
          if (!alloc_ready) $fatal(1, "no free slot in SC %0d", sc);
          slot = alloc_slot;
          if (!broken) begin
            if (handed < CELLS) begin
              if (slot != handed[CW-1:0])
                $fatal(1, "slot %0d handed out as number %0d", slot, handed);
            end else begin
              if (slot != ring[0])
                $fatal(1, "slot %0d handed out, ring head is %0d", slot, ring[0]);
              void'(ring.pop_front());
            end
          end
          handed = handed + 1;
        end

        if (p == 4 && free_due) begin
          free_valid = 1'b1;
          free_slot  = free_next;
          free_due   = 1'b0;
          ring.push_back(free_next);
        end

        if (p == 5) begin
          app_valid = 1'b1;
          app_slot  = slot;
          queue.push_back(slot);
          if ((sc % 3 != 2 || sc > 250) && avail[0]) eg_req = 1'b1;
        end

        #1;
        if (eg_req && pop_valid) begin
          if (!broken && pop_slot != queue[0])
            $fatal(1, "popped slot %0d, queue head is %0d (SC %0d)", pop_slot, queue[0], sc);
          void'(queue.pop_front());
          free_due  = 1'b1;
          free_next = pop_slot;
          pops      = pops + 1;
        end
        @(posedge clk);
        @(negedge clk);

        // An arm is used up by the next write of its array
        if (link_write) inj_link = 1'b0;
        if (free_valid) inj_free = 1'b0;
        if (uncorr_count != 0 && !broken) begin
          broken        = 1'b1;
          fatal_sc      = sc;
          corr_at_fatal = corr_count;
        end
      end
    end

    // The broken list is not checked after its first uncorrectable entry
    $display("SCs %0d, pops %0d, corrected %0d, first uncorrectable in SC %0d", SCS, pops,
             corr_at_fatal, fatal_sc);
    if (corr_at_fatal != 2)
      $fatal(1, "%0d corrected list errors, 2 single-bit injections", corr_at_fatal);
    if (fatal_sc < SC_LINK_DOUBLE)
      $fatal(1, "no uncorrectable error after the double-bit injection");
    $display("PASS");
    $finish;
  end

endmodule

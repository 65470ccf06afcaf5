// Commit choice proof harness

module jc_rob_sel_formal (
    input logic clk_i,
    input logic prio_i,
    input logic [1:0] any_i,
    input logic [7:0] valid_i,
    input logic [7:0] cmp_i,
    input logic [7:0] exc_i,
    input logic [7:0] replay_i,
    input logic [7:0] inv_i,
    input logic [31:0] kind_i,
    input logic [7:0] fps_i,
    input logic [7:0] dyn_i,
    input logic [1:0] ra_i,
    input logic [1:0] fs_off_i,
    input logic [1:0] frm_bad_i,
    input logic [1:0] blocked_i,
    input logic [1:0] irq_i,
    input logic [1:0] irq_empty_i,
    input logic eng_idle_i,
    input logic [1:0] eng_done_i,
    input logic [1:0] drained_i,
    input logic [1:0] csr_flush_i,
    input logic [1:0] csr_fence_i,
    input logic [1:0] exit_i,
    input logic [5:0] cap_i
);

  localparam int SLOTS = 4;
  localparam logic [3:0] K_BRANCH = 4'b0001;
  localparam logic [2:0] A_RUN = 3'd1;
  localparam logic [2:0] A_SERIAL = 3'd5;

  logic [5:0] act;
  logic [7:0] mask;
  logic [5:0] lanes;
  logic [1:0] br;
  logic [1:0] flush;
  logic [1:0] start;
  logic [1:0] waiting;
  logic [3:0] first;
  logic [1:0] fpf;

  jc_rob_sel #(
      .NUM_HARTS(2)
  ) u_sel (
      .prio_i(prio_i),
      .any_i(any_i),
      .valid_i(valid_i),
      .cmp_i(cmp_i),
      .exc_i(exc_i),
      .replay_i(replay_i),
      .inv_i(inv_i),
      .kind_i(kind_i),
      .fps_i(fps_i),
      .dyn_i(dyn_i),
      .ra_i(ra_i),
      .fs_off_i(fs_off_i),
      .frm_bad_i(frm_bad_i),
      .blocked_i(blocked_i),
      .irq_i(irq_i),
      .irq_empty_i(irq_empty_i),
      .eng_idle_i(eng_idle_i),
      .eng_done_i(eng_done_i),
      .drained_i(drained_i),
      .csr_flush_i(csr_flush_i),
      .csr_fence_i(csr_fence_i),
      .exit_i(exit_i),
      .cap_i(cap_i),
      .act_o(act),
      .mask_o(mask),
      .lanes_o(lanes),
      .br_o(br),
      .flush_o(flush),
      .start_o(start),
      .wait_o(waiting),
      .first_o(first),
      .fpf_o(fpf)
  );

  // Lanes, branches and the cap of each hart
  logic [2:0] taken[2];
  logic [2:0] limit[2];
  logic [2:0] branches;
  logic [3:0] all_lanes;
  always_comb begin
    branches  = '0;
    all_lanes = {1'b0, lanes[0+:3]} + {1'b0, lanes[3+:3]};
    for (int h = 0; h < 2; h++) begin
      taken[h] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        taken[h] = taken[h] + {2'd0, mask[h*SLOTS+s]};
        branches = branches + {2'd0, mask[h*SLOTS+s] && kind_i[(h*SLOTS+s)*4+:4] == K_BRANCH};
      end
      // A cap of zero or above four acts as four (jc_rob document, Commit pipeline)
      limit[h] = (cap_i[h*3+:3] == 3'd0 || cap_i[h*3+:3] > 3'd4) ? 3'd4 : cap_i[h*3+:3];
    end
  end

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int s = 0; s < SLOTS; s++) begin
        // Only valid, complete slots commit
        assert (!mask[h*SLOTS+s] || (valid_i[h*SLOTS+s] && cmp_i[h*SLOTS+s]));
        // In slot order: no older valid slot of the row is passed over
        for (int t = 0; t < s; t++) begin
          assert (!(mask[h*SLOTS+s] && valid_i[h*SLOTS+t] && !mask[h*SLOTS+t]));
        end
      end
      // Within the hart's cap, a trap lane included
      assert (taken[h] <= limit[h]);
      assert (lanes[h*3+:3] <= limit[h]);
      assert (lanes[h*3+:3] >= taken[h]);
      assert (!(act[h*3+:3] == A_RUN || act[h*3+:3] == A_SERIAL) || lanes[h*3+:3] == taken[h]);
      // A hart that acts at the head commits one slot
      assert (act[h*3+:3] != A_SERIAL || taken[h] <= 3'd1);
      // A fence starts only after the hart's own drain, and a waiting fence starts nothing
      assert (!start[h] || drained_i[h]);
      assert (!(start[h] && waiting[h]));
      assert (!waiting[h] || (mask[h*SLOTS+:SLOTS] == '0 && !flush[h]));
      // Nothing of a blocked hart
      assert (!blocked_i[h] || (mask[h*SLOTS+:SLOTS] == '0 && lanes[h*3+:3] == '0 && !flush[h]));
    end
    // Four lanes in all, one branch, one flush and one engine start a cycle
    assert (all_lanes <= 4'd4);
    assert (branches <= 3'd1);
    assert (!(br[0] && br[1]));
    assert (!(flush[0] && flush[1]));
    assert (!(start[0] && start[1]));
  end

endmodule

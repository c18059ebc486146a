// Assertions on the shared TLB, bound into bg_stlb.
module bg_stlb_checker
  import bg_pkg::*;
#(
    parameter int unsigned SETS = 128,
    parameter int unsigned WAYS = 4,
    parameter int unsigned NUM_WALKERS = 2,
    localparam int unsigned INDEX_WIDTH = $clog2(SETS),
    localparam int unsigned TAG_WIDTH = VPN_WIDTH - INDEX_WIDTH,
    localparam int unsigned WAY_INDEX_WIDTH = $clog2(WAYS),
    localparam int unsigned WALKER_INDEX_WIDTH = (NUM_WALKERS > 1) ? $clog2(NUM_WALKERS) : 1,
    localparam int unsigned WAY_WIDTH = TAG_WIDTH + ASID_WIDTH + 1 + $bits(
        page_size_e
    ) + PPN_WIDTH + $bits(
        perm_t
    ) + NUM_HARTS,
    localparam int unsigned WORD_WIDTH = WAYS * WAY_WIDTH
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic  [         NUM_PORTS-1:0]                 req_valid,
    input logic  [         NUM_PORTS-1:0]                 req_grant,
    input logic                                           rsp_valid,
    input logic  [  PORT_INDEX_WIDTH-1:0]                 rsp_port,
    input logic                                           rsp_hit,
    input logic  [         NUM_HARTS-1:0]                 accept,
    input logic  [         NUM_HARTS-1:0]                 use_vaddr,
    input logic  [         NUM_HARTS-1:0]                 use_asid,
    input logic  [         NUM_HARTS-1:0][ VPN_WIDTH-1:0] fence_vpn,
    input logic  [         NUM_HARTS-1:0][ASID_WIDTH-1:0] fence_asid,
    input logic                                           running,
    input logic  [         NUM_HARTS-1:0]                 stlb_done,
    input logic  [         NUM_HARTS-1:0]                 fence_active,
    input logic  [              WAYS-1:0]                 way_match,
    input logic  [              WAYS-1:0]                 way_mine,
    input logic  [              WAYS-1:0]                 way_hit,
    input logic  [              SETS-1:0][      WAYS-1:0] valid,
    input logic  [              SETS-1:0]                 superpage,
    input logic                                           stage1_valid,
    input logic  [       INDEX_WIDTH-1:0]                 stage1_index,
    input logic  [              WAYS-1:0]                 stage1_valid_row,
    input leaf_t [              WAYS-1:0]                 stage1_leaves,
    input leaf_t [       NUM_WALKERS-1:0]                 install_leaf,
    input logic  [       NUM_WALKERS-1:0][ NUM_HARTS-1:0] install_harts,
    input logic  [WALKER_INDEX_WIDTH-1:0]                 install_walker,
    input logic  [   WAY_INDEX_WIDTH-1:0]                 install_way,
    input logic  [       NUM_WALKERS-1:0]                 install_valid,
    input logic  [       NUM_WALKERS-1:0]                 install_ready,
    input logic                                           install_in_stage1,
    input logic                                           scan_request,
    input logic                                           sram_enable,
    input logic                                           sram_write_enable,
    input logic  [       INDEX_WIDTH-1:0]                 sram_address,
    input logic  [        WORD_WIDTH-1:0]                 sram_write_data,
    input logic  [        WORD_WIDTH-1:0]                 sram_read_data,
    input logic                                           busy
);

  // REFERENCE STATE
  logic                        granted_q;
  logic [PORT_INDEX_WIDTH-1:0] granted_port_q;
  logic [       NUM_HARTS-1:0] fence_open_q;  // accepted, stlb_done not yet seen
  logic [PORT_INDEX_WIDTH-1:0] grant_port;
  logic                        accept_any;
  logic                        sram_read;
  logic                        sram_write;
  logic                        install_unstable;
  logic                        done_unexpected;

  always_comb begin
    grant_port = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (req_grant[port]) grant_port = PORT_INDEX_WIDTH'(port);
    end
  end

  assign accept_any = |accept;
  assign sram_read = sram_enable && !sram_write_enable;
  assign sram_write = sram_enable && sram_write_enable;
  assign done_unexpected   = |(stlb_done & ~fence_open_q) || ((|stlb_done) && !running) ||
      (fence_open_q != (fence_active | stlb_done));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_q      <= 1'b0;
      granted_port_q <= '0;
      fence_open_q   <= '0;
    end else begin
      granted_q      <= |req_grant;
      granted_port_q <= grant_port;
      fence_open_q   <= (fence_open_q & ~stlb_done) | accept;
    end
  end

  // SRAM WORD LAYOUT, as in the shared TLB
  typedef struct packed {
    logic [TAG_WIDTH-1:0]  tag;
    logic [ASID_WIDTH-1:0] asid;
    logic                  is_global;
    page_size_e            size;
    logic [PPN_WIDTH-1:0]  ppn;
    perm_t                 perm;
    logic [NUM_HARTS-1:0]  harts;
  } way_t;

  // The hart mask is not part of the leaf.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic leaf_t way_leaf(way_t way, logic [INDEX_WIDTH-1:0] set);
    leaf_t leaf;
    leaf.vpn       = {way.tag, set};
    leaf.asid      = way.asid;
    leaf.is_global = way.is_global;
    leaf.size      = way.size;
    leaf.ppn       = way.ppn;
    leaf.perm      = way.perm;
    return leaf;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // SHADOW OF THE SRAM
  // Every valid way was written through the write port, so the shadow needs no reset.
  way_t [SETS-1:0][WAYS-1:0] shadow_q;
  way_t [WAYS-1:0]           read_ways;
  logic                      shadow_mismatch;

  assign read_ways = sram_read_data;

  always_ff @(posedge clk) begin
    if (sram_write) shadow_q[sram_address] <= sram_write_data;
  end

  always_comb begin
    shadow_mismatch = 1'b0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (stage1_valid && stage1_valid_row[way] &&
          (read_ways[way] != shadow_q[stage1_index][way])) begin
        shadow_mismatch = 1'b1;
      end
    end
  end

  // STALE TAGS
  // A valid way is tagged for a hart when that hart's fence covers it at acceptance. Only an
  // install into the way removes the tag. The install handshake below shows that every written
  // leaf was on offer after the latest acceptance, and a walker offers nothing from before it.
  logic [     SETS-1:0][WAYS-1:0][NUM_HARTS-1:0] stale_q;
  logic                                          stale_hit;
  logic [NUM_HARTS-1:0]                          stale_after_done;

  always_ff @(posedge clk) begin
    for (int unsigned set = 0; set < SETS; set++) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        for (int unsigned hart = 0; hart < NUM_HARTS; hart++) begin
          if (!rst_n) begin
            stale_q[set][way][hart] <= 1'b0;
          end else if (sram_write && (sram_address == INDEX_WIDTH'(set)) &&
                       (install_way == WAY_INDEX_WIDTH'(way))) begin
            stale_q[set][way][hart] <= 1'b0;
          end else if (accept[hart] && valid[set][way] && fence_covers(
                  way_leaf(
                      shadow_q[set][way], INDEX_WIDTH'(set)
                  ),
                  use_vaddr[hart],
                  use_asid[hart],
                  fence_vpn[hart],
                  fence_asid[hart]
              )) begin
            stale_q[set][way][hart] <= 1'b1;
          end
        end
      end
    end
  end

  // A lookup hit is taken from a way that no accepted fence covers, and once a hart's fence is
  // done no valid way carries its tag.
  always_comb begin
    stale_hit        = 1'b0;
    stale_after_done = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (rsp_valid && way_hit[way] && (stale_q[stage1_index][way] != '0)) stale_hit = 1'b1;
    end
    for (int unsigned hart = 0; hart < NUM_HARTS; hart++) begin
      if (stlb_done[hart] || !fence_open_q[hart]) begin
        for (int unsigned set = 0; set < SETS; set++) begin
          for (int unsigned way = 0; way < WAYS; way++) begin
            if (valid[set][way] && stale_q[set][way][hart]) stale_after_done[hart] = 1'b1;
          end
        end
      end
    end
  end

  // A vaddr fence reads only its own set and the flagged ones, so a set that holds a valid
  // entry larger than 4 KiB must carry the flag.
  logic flag_missing;

  always_comb begin
    flag_missing = 1'b0;
    for (int unsigned set = 0; set < SETS; set++) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        if (valid[set][way] && (shadow_q[set][way].size != PAGE_4K) && !superpage[set]) begin
          flag_missing = 1'b1;
        end
      end
    end
  end

  // WHOLE-SET MULTI-HIT
  // Checked on every SRAM read, whatever the operation, and on the shadow of every set.
  logic set_overlap;
  logic held_overlap;

  always_comb begin
    held_overlap = 1'b0;
    for (int unsigned set = 0; set < SETS; set++) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        for (int unsigned other = way + 1; other < WAYS; other++) begin
          if (valid[set][way] && valid[set][other] && leaf_overlaps(
                  way_leaf(
                      shadow_q[set][way], INDEX_WIDTH'(set)
                  ),
                  way_leaf(
                      shadow_q[set][other], INDEX_WIDTH'(set))
              )) begin
            held_overlap = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    set_overlap = 1'b0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      for (int unsigned other = way + 1; other < WAYS; other++) begin
        if (stage1_valid && stage1_valid_row[way] && stage1_valid_row[other] && leaf_overlaps(
                stage1_leaves[way], stage1_leaves[other]
            )) begin
          set_overlap = 1'b1;
        end
      end
    end
  end

  // INSTALL HANDSHAKE
  // A walker offers its install until the write, which is the ready, or until a fence is
  // accepted. The write carries exactly the offered leaf.
  logic  [NUM_WALKERS-1:0]                offered_q;
  leaf_t [NUM_WALKERS-1:0]                offered_leaf_q;
  logic  [NUM_WALKERS-1:0][NUM_HARTS-1:0] offered_harts_q;
  way_t  [       WAYS-1:0]                write_ways;
  logic                                   write_without_token;
  logic                                   write_wrong_leaf;
  logic                                   ready_without_write;

  assign write_ways = sram_write_data;

  always_ff @(posedge clk) begin
    for (int unsigned walker = 0; walker < NUM_WALKERS; walker++) begin
      if (!rst_n || accept_any) begin
        offered_q[walker] <= 1'b0;
      end else begin
        offered_q[walker] <= install_valid[walker] && !install_ready[walker];
      end
      offered_leaf_q[walker]  <= install_leaf[walker];
      offered_harts_q[walker] <= install_harts[walker];
    end
  end

  always_comb begin
    install_unstable = 1'b0;
    for (int unsigned walker = 0; walker < NUM_WALKERS; walker++) begin
      if (install_valid[walker] && (install_harts[walker] == '0)) begin
        install_unstable = 1'b1;
      end
      if (offered_q[walker] && !accept_any && (!install_valid[walker] ||
          (install_leaf[walker] != offered_leaf_q[walker]) ||
          (install_harts[walker] != offered_harts_q[walker]))) begin
        install_unstable = 1'b1;
      end
    end
  end

  assign write_without_token = sram_write && !install_valid[install_walker];
  assign write_wrong_leaf = sram_write && (way_leaf(
      write_ways[install_way], sram_address
  ) != install_leaf[install_walker]);
  assign ready_without_write = |(install_ready & ~install_valid) ||
      ((|install_ready) && !sram_write) ||
      (sram_write && (install_ready != (NUM_WALKERS'(1) << install_walker)));

  // INSTALL WRITE BOUND
  // An install is written at most 11 cycles after its first offer unless a fence is accepted.
  // The count is held at zero while a fence runs here, because a scan goes ahead of installs.
  // The miss tracker starts no walk while a fence runs, so in the block the count always starts
  // at the first offer.
  localparam int unsigned WAIT_WIDTH = 4;
  localparam logic [WAIT_WIDTH-1:0] INSTALL_WRITE_BOUND = 4'd11;

  logic [NUM_WALKERS-1:0][WAIT_WIDTH-1:0] install_wait_q;
  logic                                   install_late;

  always_ff @(posedge clk) begin
    for (int unsigned walker = 0; walker < NUM_WALKERS; walker++) begin
      if (!rst_n || !install_valid[walker] || install_ready[walker] || accept_any ||
          (fence_active != '0)) begin
        install_wait_q[walker] <= '0;
      end else if (install_wait_q[walker] != '1) begin
        install_wait_q[walker] <= install_wait_q[walker] + 1'b1;
      end
    end
  end

  always_comb begin
    install_late = 1'b0;
    for (int unsigned walker = 0; walker < NUM_WALKERS; walker++) begin
      if (install_valid[walker] && !install_ready[walker] && !accept_any &&
          (install_wait_q[walker] >= INSTALL_WRITE_BOUND)) begin
        install_late = 1'b1;
      end
    end
  end

`ifdef FORMAL

  // Yosys has no $onehot0, so the one-hot tests are spelled out.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert ((req_grant & (req_grant - 1'b1)) == '0);
      assert ((req_grant & ~req_valid) == '0);
      assert (rsp_valid == granted_q);
      assert (!rsp_valid || (rsp_port == granted_port_q));
      assert (!rsp_hit || rsp_valid);
      assert (!rsp_valid || ((way_match & (way_match - 1'b1)) == '0));
      assert (!rsp_valid || ((way_mine & (way_mine - 1'b1)) == '0));
      assert (!accept_any || !sram_write);
      assert (!install_unstable);
      assert (!ready_without_write);
      assert (!done_unexpected);
      assert (!sram_read || (|req_grant) || scan_request || (|install_valid));
      assert (!sram_write || install_in_stage1);
      assert ((|req_valid) || busy || (|install_valid) || !sram_enable);
      assert (!shadow_mismatch);
      assert (!stale_hit);
      assert (stale_after_done == '0);
      assert (!flag_missing);
      assert (!set_overlap);
      assert (!held_overlap);
      assert (!write_without_token);
      assert (!write_wrong_leaf);
      assert (!install_late);
    end
  end

`else

  default clocking @(posedge clk);
  endclocking

  // Random initial state can show a clock edge at time zero, before reset is applied.
  default disable iff (!rst_n || ($time == 0));

  // LOOKUP HANDSHAKE
  a_one_grant :
  assert property ($onehot0(req_grant));

  a_grant_requested :
  assert property ((req_grant & ~req_valid) == '0);

  a_rsp_after_grant :
  assert property (rsp_valid == granted_q);

  a_rsp_port :
  assert property (rsp_valid |-> rsp_port == granted_port_q);

  a_hit_with_rsp :
  assert property (rsp_hit |-> rsp_valid);

  // NO MULTI-HIT
  a_single_match :
  assert property (rsp_valid |-> $onehot0(way_match));

  a_single_hart_match :
  assert property (rsp_valid |-> $onehot0(way_mine));

  a_no_overlap_in_set :
  assert property (!set_overlap);

  a_no_overlap_held :
  assert property (!held_overlap);

  // FENCE ORDER
  a_no_stale_hit :
  assert property (!stale_hit);

  a_no_stale_after_done :
  assert property (stale_after_done == '0);

  a_superpage_flag :
  assert property (!flag_missing);

  a_read_matches_writes :
  assert property (!shadow_mismatch);

  // INSTALLS AND FENCES
  a_write_has_install :
  assert property (!write_without_token);

  a_write_is_install :
  assert property (!write_wrong_leaf);

  a_ready_is_write :
  assert property (!ready_without_write);

  a_no_write_at_accept :
  assert property (accept_any |-> !sram_write);

  a_install_held :
  assert property (!install_unstable);

  a_install_written_in_time :
  assert property (!install_late);

  a_done_for_running_fence :
  assert property (!done_unexpected);

  // SRAM ACTIVITY
  a_read_on_work :
  assert property (sram_read |-> (|req_grant) || scan_request || (|install_valid));

  a_write_on_install :
  assert property (sram_write |-> install_in_stage1);

  a_idle_sram :
  assert property (!(|req_valid) && !busy && !(|install_valid) |-> !sram_enable);

`endif

endmodule

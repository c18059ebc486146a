// Cover points of the test plan for bg_tlb_top.
module bg_cover
  import bg_pkg::*;
#(
    parameter int unsigned NUM_WALKERS = 2,
    localparam int unsigned MAX_WALKERS = 1 << AXI_ID_WIDTH,
    localparam int unsigned WALKER_INDEX_WIDTH = (NUM_WALKERS > 1) ? $clog2(NUM_WALKERS) : 1
) (
    input logic clk,
    input logic rst_n,

    // FENCES
    input logic [NUM_HARTS-1:0] fence_valid,
    input logic [NUM_HARTS-1:0] fence_accept,
    input logic [NUM_HARTS-1:0] fence_use_vaddr,
    input logic [NUM_HARTS-1:0] fence_use_asid,
    input logic [NUM_HARTS-1:0] fence_running,
    input logic                 fence_hold,

    // WALKERS, one entry per AXI ID
    // The small build repeats walker 0 in the unused entry, which is never read.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [MAX_WALKERS-1:0]                  walker_active,
    input logic [MAX_WALKERS-1:0]                  walker_ar_pending,
    input logic [MAX_WALKERS-1:0]                  walker_read_outstanding,
    input logic [MAX_WALKERS-1:0]                  walker_install_pending,
    input logic [MAX_WALKERS-1:0][LEVEL_WIDTH-1:0] walker_level,
    input logic [MAX_WALKERS-1:0]                  walker_r_beat,
    input logic [MAX_WALKERS-1:0]                  walker_live,
    input logic [MAX_WALKERS-1:0]                  pte_reserved,
    input logic [MAX_WALKERS-1:0]                  pointer_fault,
    input logic [MAX_WALKERS-1:0]                  napot_fault,
    input logic [MAX_WALKERS-1:0]                  misaligned,
    input logic [MAX_WALKERS-1:0]                  access_clear,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_WALKERS-1:0]                  walker_busy,

    // AXI READ
    input logic                    m_axi_arvalid,
    input logic                    m_axi_arready,
    input logic [AXI_ID_WIDTH-1:0] m_axi_arid,
    input logic [             1:0] m_axi_rresp,

    // MISS TRACKER AND WALK CACHE
    input logic [  NUM_PORTS-1:0]                         slot_attached,
    input logic [  NUM_PORTS-1:0][WALKER_INDEX_WIDTH-1:0] slot_walker,
    input logic                                           wc_probe_valid,
    input logic                                           wc_probe_hit,
    input logic [LEVEL_WIDTH-1:0]                         wc_start_level,

    // HITS
    input logic       [NUM_PORTS-1:0] utlb_touch,
    input page_size_e [NUM_PORTS-1:0] utlb_size,
    input logic                       stlb_rsp_valid,
    input logic                       stlb_rsp_hit,
    input page_size_e                 stlb_rsp_size,

    // RESPONSES
    input logic [NUM_PORTS-1:0] rsp_valid,
    input logic [NUM_PORTS-1:0] rsp_ready,
    input logic [NUM_PORTS-1:0] rsp_passthrough,

    // Q-CHANNEL
    input logic qaccept_n,
    input logic qdeny,
    input logic wake_clear
);

  localparam int unsigned FORMS = 4;
  localparam int unsigned WALK_STATES = 4;
  localparam int unsigned LEVELS = 3;
  localparam int unsigned CAUSES = 5;

  localparam int unsigned FORM_GLOBAL = 0;
  localparam int unsigned FORM_ASID = 1;
  localparam int unsigned FORM_VADDR = 2;
  localparam int unsigned FORM_VADDR_ASID = 3;

  localparam int unsigned STATE_AR_HELD = 0;
  localparam int unsigned STATE_READ_OUTSTANDING = 1;
  localparam int unsigned STATE_LEAF_HELD = 2;
  localparam int unsigned STATE_IDLE = 3;

  localparam int unsigned CAUSE_RESERVED = 0;
  localparam int unsigned CAUSE_POINTER = 1;
  localparam int unsigned CAUSE_NAPOT = 2;
  localparam int unsigned CAUSE_MISALIGNED = 3;
  localparam int unsigned CAUSE_ACCESS_CLEAR = 4;

  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // WALK STATE
  // An AR counts as held until the subordinate takes it, also once the AXI port has registered
  // it, because the small build never holds one inside the walker.
  logic [NUM_WALKERS-1:0] ar_held;
  logic [NUM_WALKERS-1:0] read_outstanding;
  logic [NUM_WALKERS-1:0] leaf_held;
  logic [WALK_STATES-1:0] walk_state;

  for (genvar walker = 0; walker < NUM_WALKERS; walker++) begin : g_walker
    logic on_bus;

    assign on_bus = m_axi_arvalid && !m_axi_arready && (m_axi_arid == AXI_ID_WIDTH'(walker));
    assign ar_held[walker] = walker_active[walker] &&
        (walker_ar_pending[walker] || (walker_read_outstanding[walker] && on_bus));
    assign read_outstanding[walker] = walker_active[walker] && walker_read_outstanding[walker] &&
        !on_bus;
    assign leaf_held[walker] = walker_active[walker] && walker_install_pending[walker];
  end

  assign walk_state[STATE_AR_HELD]          = |ar_held;
  assign walk_state[STATE_READ_OUTSTANDING] = |read_outstanding;
  assign walk_state[STATE_LEAF_HELD]        = |leaf_held;
  assign walk_state[STATE_IDLE]             = !(|walker_busy);

  // FENCE FORM AGAINST WALK STATE
  logic [NUM_HARTS-1:0][FORMS-1:0][WALK_STATES-1:0] fence_case;

  always_comb begin
    for (int unsigned hart = 0; hart < NUM_HARTS; hart++) begin
      logic [FORMS-1:0] form;
      form[FORM_GLOBAL]     = !fence_use_vaddr[hart] && !fence_use_asid[hart];
      form[FORM_ASID]       = !fence_use_vaddr[hart] && fence_use_asid[hart];
      form[FORM_VADDR]      = fence_use_vaddr[hart] && !fence_use_asid[hart];
      form[FORM_VADDR_ASID] = fence_use_vaddr[hart] && fence_use_asid[hart];
      for (int unsigned index = 0; index < FORMS; index++) begin
        fence_case[hart][index] = {WALK_STATES{fence_accept[hart] && form[index]}} & walk_state;
      end
    end
  end

  // PTE FAULT CAUSES
  // Each checked PTE is counted under the first cause in the order of the translation algorithm.
  logic [LEVELS-1:0][CAUSES-1:0] fault_case;
  logic [LEVELS-1:0]             slverr_case;
  logic [LEVELS-1:0]             decerr_case;

  always_comb begin
    fault_case  = '0;
    slverr_case = '0;
    decerr_case = '0;
    for (int unsigned walker = 0; walker < NUM_WALKERS; walker++) begin
      logic [CAUSES-1:0] cause;
      logic              checked;
      checked = walker_r_beat[walker] && walker_live[walker];
      cause[CAUSE_RESERVED] = pte_reserved[walker];
      cause[CAUSE_POINTER] = !pte_reserved[walker] && pointer_fault[walker];
      cause[CAUSE_NAPOT] = !pte_reserved[walker] && !pointer_fault[walker] && napot_fault[walker];
      cause[CAUSE_MISALIGNED] = !pte_reserved[walker] && !pointer_fault[walker] &&
          !napot_fault[walker] && misaligned[walker];
      cause[CAUSE_ACCESS_CLEAR] = !pte_reserved[walker] && !pointer_fault[walker] &&
          !napot_fault[walker] && !misaligned[walker] && access_clear[walker];
      for (int unsigned level = 0; level < LEVELS; level++) begin
        if (checked && (walker_level[walker] == LEVEL_WIDTH'(level))) begin
          if (m_axi_rresp == AXI_RESP_SLVERR) slverr_case[level] = 1'b1;
          if (m_axi_rresp == AXI_RESP_DECERR) decerr_case[level] = 1'b1;
          if (!m_axi_rresp[1]) fault_case[level] = fault_case[level] | cause;
        end
      end
    end
  end

  // MERGE OF BOTH HARTS
  logic merged_harts;

  always_comb begin
    merged_harts = 1'b0;
    for (int unsigned first = 0; first < NUM_PORTS / 2; first++) begin
      for (int unsigned second = NUM_PORTS / 2; second < NUM_PORTS; second++) begin
        if (slot_attached[first] && slot_attached[second] &&
            (slot_walker[first] == slot_walker[second])) begin
          merged_harts = 1'b1;
        end
      end
    end
  end

  // PAGE SIZE OF HITS
  logic [3:0] utlb_hit_size;
  logic [3:0] stlb_hit_size;

  always_comb begin
    utlb_hit_size = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (utlb_touch[port]) utlb_hit_size[utlb_size[port]] = 1'b1;
    end
    stlb_hit_size = '0;
    if (stlb_rsp_valid && stlb_rsp_hit) stlb_hit_size[stlb_rsp_size] = 1'b1;
  end

  // WITHDRAWN RESPONSE
  logic withdrawn_held;

  assign withdrawn_held = (|fence_accept) && (|(rsp_valid & ~rsp_ready & ~rsp_passthrough));

  // Q-CHANNEL EVENTS
  logic past_qaccept_n_q;
  logic past_qdeny_q;
  logic accepted_q;  // stop accepted, wake clear not yet seen

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_qaccept_n_q <= 1'b0;
      past_qdeny_q     <= 1'b0;
      accepted_q       <= 1'b0;
    end else begin
      past_qaccept_n_q <= qaccept_n;
      past_qdeny_q     <= qdeny;
      if (past_qaccept_n_q && !qaccept_n) begin
        accepted_q <= 1'b1;
      end else if (wake_clear) begin
        accepted_q <= 1'b0;
      end
    end
  end

  // FENCE FORMS AND WALK STATES
  cp_fence_h0_global_ar_held :
  cover property (@(posedge clk) disable iff (!rst_n) fence_case[0][FORM_GLOBAL][STATE_AR_HELD]);
  cp_fence_h0_global_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      fence_case[0][FORM_GLOBAL][STATE_READ_OUTSTANDING]);
  cp_fence_h0_global_leaf_held :
  cover property (@(posedge clk) disable iff (!rst_n) fence_case[0][FORM_GLOBAL][STATE_LEAF_HELD]);
  cp_fence_h0_global_idle :
  cover property (@(posedge clk) disable iff (!rst_n) fence_case[0][FORM_GLOBAL][STATE_IDLE]);
  cp_fence_h0_asid_ar_held :
  cover property (@(posedge clk) disable iff (!rst_n) fence_case[0][FORM_ASID][STATE_AR_HELD]);
  cp_fence_h0_asid_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      fence_case[0][FORM_ASID][STATE_READ_OUTSTANDING]);
  cp_fence_h0_asid_leaf_held :
  cover property (@(posedge clk) disable iff (!rst_n) fence_case[0][FORM_ASID][STATE_LEAF_HELD]);
  cp_fence_h0_asid_idle :
  cover property (@(posedge clk) disable iff (!rst_n) fence_case[0][FORM_ASID][STATE_IDLE]);
  cp_fence_h0_vaddr_ar_held :
  cover property (@(posedge clk) disable iff (!rst_n) fence_case[0][FORM_VADDR][STATE_AR_HELD]);
  cp_fence_h0_vaddr_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      fence_case[0][FORM_VADDR][STATE_READ_OUTSTANDING]);
  cp_fence_h0_vaddr_leaf_held :
  cover property (@(posedge clk) disable iff (!rst_n) fence_case[0][FORM_VADDR][STATE_LEAF_HELD]);
  cp_fence_h0_vaddr_idle :
  cover property (@(posedge clk) disable iff (!rst_n) fence_case[0][FORM_VADDR][STATE_IDLE]);
  cp_fence_h0_vaddr_asid_ar_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      fence_case[0][FORM_VADDR_ASID][STATE_AR_HELD]);
  cp_fence_h0_vaddr_asid_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      fence_case[0][FORM_VADDR_ASID][STATE_READ_OUTSTANDING]);
  cp_fence_h0_vaddr_asid_leaf_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      fence_case[0][FORM_VADDR_ASID][STATE_LEAF_HELD]);
  cp_fence_h0_vaddr_asid_idle :
  cover property (@(posedge clk) disable iff (!rst_n) fence_case[0][FORM_VADDR_ASID][STATE_IDLE]);

  cp_fence_h1_global_ar_held :
  cover property (@(posedge clk) disable iff (!rst_n) fence_case[1][FORM_GLOBAL][STATE_AR_HELD]);
  cp_fence_h1_global_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      fence_case[1][FORM_GLOBAL][STATE_READ_OUTSTANDING]);
  cp_fence_h1_global_leaf_held :
  cover property (@(posedge clk) disable iff (!rst_n) fence_case[1][FORM_GLOBAL][STATE_LEAF_HELD]);
  cp_fence_h1_global_idle :
  cover property (@(posedge clk) disable iff (!rst_n) fence_case[1][FORM_GLOBAL][STATE_IDLE]);
  cp_fence_h1_asid_ar_held :
  cover property (@(posedge clk) disable iff (!rst_n) fence_case[1][FORM_ASID][STATE_AR_HELD]);
  cp_fence_h1_asid_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      fence_case[1][FORM_ASID][STATE_READ_OUTSTANDING]);
  cp_fence_h1_asid_leaf_held :
  cover property (@(posedge clk) disable iff (!rst_n) fence_case[1][FORM_ASID][STATE_LEAF_HELD]);
  cp_fence_h1_asid_idle :
  cover property (@(posedge clk) disable iff (!rst_n) fence_case[1][FORM_ASID][STATE_IDLE]);
  cp_fence_h1_vaddr_ar_held :
  cover property (@(posedge clk) disable iff (!rst_n) fence_case[1][FORM_VADDR][STATE_AR_HELD]);
  cp_fence_h1_vaddr_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      fence_case[1][FORM_VADDR][STATE_READ_OUTSTANDING]);
  cp_fence_h1_vaddr_leaf_held :
  cover property (@(posedge clk) disable iff (!rst_n) fence_case[1][FORM_VADDR][STATE_LEAF_HELD]);
  cp_fence_h1_vaddr_idle :
  cover property (@(posedge clk) disable iff (!rst_n) fence_case[1][FORM_VADDR][STATE_IDLE]);
  cp_fence_h1_vaddr_asid_ar_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      fence_case[1][FORM_VADDR_ASID][STATE_AR_HELD]);
  cp_fence_h1_vaddr_asid_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      fence_case[1][FORM_VADDR_ASID][STATE_READ_OUTSTANDING]);
  cp_fence_h1_vaddr_asid_leaf_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      fence_case[1][FORM_VADDR_ASID][STATE_LEAF_HELD]);
  cp_fence_h1_vaddr_asid_idle :
  cover property (@(posedge clk) disable iff (!rst_n) fence_case[1][FORM_VADDR_ASID][STATE_IDLE]);

  // FENCE CONCURRENCY
  cp_fence_both_harts :
  cover property (@(posedge clk) disable iff (!rst_n) &fence_running);
  cp_fence_at_replay_limit :
  cover property (@(posedge clk) disable iff (!rst_n) (|fence_valid) && fence_hold);
  cp_withdrawn_response_held :
  cover property (@(posedge clk) disable iff (!rst_n) withdrawn_held);

  // MERGE AND WALKERS
  cp_merge_both_harts :
  cover property (@(posedge clk) disable iff (!rst_n) merged_harts);

  if (NUM_WALKERS > 1) begin : g_two_walkers
    cp_both_walkers_busy :
    cover property (@(posedge clk) disable iff (!rst_n) &walker_busy);
  end

  // WALK CACHE
  cp_wc_hit_level2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      wc_probe_valid && wc_probe_hit && (wc_start_level == LEVEL_WIDTH'(1)));
  cp_wc_hit_level1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      wc_probe_valid && wc_probe_hit && (wc_start_level == LEVEL_WIDTH'(0)));

  // PTE FAULTS BY LEVEL
  cp_fault_reserved_l2 :
  cover property (@(posedge clk) disable iff (!rst_n) fault_case[2][CAUSE_RESERVED]);
  cp_fault_reserved_l1 :
  cover property (@(posedge clk) disable iff (!rst_n) fault_case[1][CAUSE_RESERVED]);
  cp_fault_reserved_l0 :
  cover property (@(posedge clk) disable iff (!rst_n) fault_case[0][CAUSE_RESERVED]);
  cp_fault_pointer_l2 :
  cover property (@(posedge clk) disable iff (!rst_n) fault_case[2][CAUSE_POINTER]);
  cp_fault_pointer_l1 :
  cover property (@(posedge clk) disable iff (!rst_n) fault_case[1][CAUSE_POINTER]);
  cp_fault_pointer_l0 :
  cover property (@(posedge clk) disable iff (!rst_n) fault_case[0][CAUSE_POINTER]);
  cp_fault_napot_l2 :
  cover property (@(posedge clk) disable iff (!rst_n) fault_case[2][CAUSE_NAPOT]);
  cp_fault_napot_l1 :
  cover property (@(posedge clk) disable iff (!rst_n) fault_case[1][CAUSE_NAPOT]);
  cp_fault_napot_l0 :
  cover property (@(posedge clk) disable iff (!rst_n) fault_case[0][CAUSE_NAPOT]);
  cp_fault_misaligned_l2 :
  cover property (@(posedge clk) disable iff (!rst_n) fault_case[2][CAUSE_MISALIGNED]);
  cp_fault_misaligned_l1 :
  cover property (@(posedge clk) disable iff (!rst_n) fault_case[1][CAUSE_MISALIGNED]);
  cp_fault_access_clear_l2 :
  cover property (@(posedge clk) disable iff (!rst_n) fault_case[2][CAUSE_ACCESS_CLEAR]);
  cp_fault_access_clear_l1 :
  cover property (@(posedge clk) disable iff (!rst_n) fault_case[1][CAUSE_ACCESS_CLEAR]);
  cp_fault_access_clear_l0 :
  cover property (@(posedge clk) disable iff (!rst_n) fault_case[0][CAUSE_ACCESS_CLEAR]);

  // AXI ERRORS BY LEVEL
  cp_slverr_l2 :
  cover property (@(posedge clk) disable iff (!rst_n) slverr_case[2]);
  cp_slverr_l1 :
  cover property (@(posedge clk) disable iff (!rst_n) slverr_case[1]);
  cp_slverr_l0 :
  cover property (@(posedge clk) disable iff (!rst_n) slverr_case[0]);
  cp_decerr_l2 :
  cover property (@(posedge clk) disable iff (!rst_n) decerr_case[2]);
  cp_decerr_l1 :
  cover property (@(posedge clk) disable iff (!rst_n) decerr_case[1]);
  cp_decerr_l0 :
  cover property (@(posedge clk) disable iff (!rst_n) decerr_case[0]);

  // HITS BY PAGE SIZE
  cp_utlb_hit_4k :
  cover property (@(posedge clk) disable iff (!rst_n) utlb_hit_size[PAGE_4K]);
  cp_utlb_hit_64k :
  cover property (@(posedge clk) disable iff (!rst_n) utlb_hit_size[PAGE_64K]);
  cp_utlb_hit_2m :
  cover property (@(posedge clk) disable iff (!rst_n) utlb_hit_size[PAGE_2M]);
  cp_utlb_hit_1g :
  cover property (@(posedge clk) disable iff (!rst_n) utlb_hit_size[PAGE_1G]);
  cp_stlb_hit_4k :
  cover property (@(posedge clk) disable iff (!rst_n) stlb_hit_size[PAGE_4K]);
  cp_stlb_hit_64k :
  cover property (@(posedge clk) disable iff (!rst_n) stlb_hit_size[PAGE_64K]);
  cp_stlb_hit_2m :
  cover property (@(posedge clk) disable iff (!rst_n) stlb_hit_size[PAGE_2M]);
  cp_stlb_hit_1g :
  cover property (@(posedge clk) disable iff (!rst_n) stlb_hit_size[PAGE_1G]);

  // Q-CHANNEL
  cp_qchannel_accept :
  cover property (@(posedge clk) disable iff (!rst_n) past_qaccept_n_q && !qaccept_n);
  cp_qchannel_deny :
  cover property (@(posedge clk) disable iff (!rst_n) !past_qdeny_q && qdeny);
  cp_qchannel_wake_clear :
  cover property (@(posedge clk) disable iff (!rst_n) accepted_q && wake_clear);

endmodule

// Sv39 page-table walker with Svnapot and Svade checks, one walk at a time.
module bg_ptw
  import bg_pkg::*;
#(
    parameter int unsigned WALKER_INDEX = 0
) (
    input logic                clk,
    input logic                rst_n,
          bg_walk_if.walker    walk,
          bg_install_if.walker install,
          bg_axi_rd_if.walker  axi,
          bg_inval_if.member   inval
);

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam int unsigned PTE_BYTES_LOG2 = 3;
  localparam int unsigned NAPOT_BITS = $bits(NAPOT_64K_PPN);

  localparam logic [LEVEL_WIDTH-1:0] LEVEL_4K = 2'd0;
  localparam logic [LEVEL_WIDTH-1:0] LEVEL_2M = 2'd1;
  localparam logic [LEVEL_WIDTH-1:0] LEVEL_1G = 2'd2;

  if (WALKER_INDEX >= (1 << AXI_ID_WIDTH)) begin : g_index_check
    $error("bg_ptw: WALKER_INDEX does not fit an AXI ID");
  end

  typedef struct packed {
    logic                   active;            // walk, stale read or install outstanding
    logic                   stale;
    logic                   ar_pending;        // AR presented from registers, not yet taken
    logic                   read_outstanding;
    logic                   wc_pending;        // non-leaf PTE offered to the walk cache
    logic                   install_pending;
    logic [LEVEL_WIDTH-1:0] level;
    logic [VPN_WIDTH-1:0]   vpn;
    logic [ASID_WIDTH-1:0]  asid;
    logic                   is_global;
    logic [PPN_WIDTH-1:0]   ppn;               // next table, then the leaf PPN
    page_size_e             size;
    perm_t                  perm;
    logic [NUM_HARTS-1:0]   harts;
  } walker_state_t;

  walker_state_t                        state_q;
  walker_state_t                        state_d;

  logic                                 clock_enable;
  logic                                 gated_clk;
  logic                                 fence_accept;
  logic                                 live;
  logic                                 r_beat;
  logic                                 read_issued;

  logic          [       PTE_WIDTH-1:0] pte;
  logic          [       PPN_WIDTH-1:0] pte_ppn;
  logic                                 pte_leaf;
  logic                                 resp_error;
  logic                                 pte_reserved;
  logic                                 pointer_fault;
  logic                                 napot_fault;
  logic                                 misaligned;
  logic                                 access_clear;
  logic                                 page_fault;
  logic                                 descend;
  fault_e                               leaf_fault;
  page_size_e                           leaf_size;
  perm_t                                leaf_perm;
  logic                                 leaf_global;

  logic          [     LEVEL_WIDTH-1:0] table_level;
  logic          [       VPN_WIDTH-1:0] table_vpn;
  logic          [       PPN_WIDTH-1:0] table_ppn;
  logic          [2*VPN_PART_WIDTH-1:0] wc_key;

  function automatic logic [VPN_PART_WIDTH-1:0] vpn_part(logic [VPN_WIDTH-1:0] vpn,
                                                         logic [LEVEL_WIDTH-1:0] level);
    case (level)
      LEVEL_4K: return vpn[VPN_PART_WIDTH-1:0];
      LEVEL_2M: return vpn[2*VPN_PART_WIDTH-1:VPN_PART_WIDTH];
      default:  return vpn[VPN_WIDTH-1:2*VPN_PART_WIDTH];
    endcase
  endfunction

  assign fence_accept = |inval.accept;
  assign live = !state_q.stale && !fence_accept;
  assign r_beat = axi.r_valid && state_q.read_outstanding;

  // PTE CHECKS
  assign pte = axi.r_data;
  assign pte_ppn = pte[PTE_PPN_MSB:PTE_PPN_LSB];
  assign pte_leaf = pte[PTE_R] || pte[PTE_X];
  assign resp_error = axi.r_resp != AXI_RESP_OKAY;

  assign pte_reserved = !pte[PTE_V] || (pte[PTE_W] && !pte[PTE_R]) ||
      (|pte[PTE_RESERVED_MSB:PTE_RESERVED_LSB]) || (|pte[PTE_PBMT_MSB:PTE_PBMT_LSB]);

  assign pointer_fault = !pte_leaf && ((state_q.level == LEVEL_4K) ||
      pte[PTE_N] || pte[PTE_D] || pte[PTE_A] || pte[PTE_U]);

  assign napot_fault = pte_leaf && pte[PTE_N] &&
      ((state_q.level != LEVEL_4K) || (pte_ppn[NAPOT_BITS-1:0] != NAPOT_64K_PPN));

  always_comb begin
    case (state_q.level)
      LEVEL_2M: misaligned = pte_leaf && (|pte_ppn[VPN_PART_WIDTH-1:0]);
      LEVEL_1G: misaligned = pte_leaf && (|pte_ppn[2*VPN_PART_WIDTH-1:0]);
      default:  misaligned = 1'b0;
    endcase
  end

  assign access_clear = pte_leaf && !pte[PTE_A];
  assign page_fault   = pte_reserved || pointer_fault || napot_fault || misaligned || access_clear;
  assign descend      = !resp_error && !page_fault && !pte_leaf;

  always_comb begin
    if (resp_error) leaf_fault = FAULT_ACCESS;
    else if (page_fault) leaf_fault = FAULT_PAGE;
    else leaf_fault = FAULT_NONE;
  end

  // LEAF
  always_comb begin
    case (state_q.level)
      LEVEL_1G: leaf_size = PAGE_1G;
      LEVEL_2M: leaf_size = PAGE_2M;
      default:  leaf_size = pte[PTE_N] ? PAGE_64K : PAGE_4K;
    endcase
  end

  assign leaf_perm = '{
          d: pte[PTE_D],
          u: pte[PTE_U],
          x: pte[PTE_X],
          w: pte[PTE_W],
          r: pte[PTE_R]
      };
  assign leaf_global = state_q.is_global || pte[PTE_G];

  // RESULT
  // After the last R beat the leaf waits in the install registers, and the miss tracker still
  // hands it to equal misses until the shared TLB has written it.
  leaf_t arrived_leaf;
  leaf_t held_leaf;

  assign arrived_leaf = '{
          vpn: state_q.vpn,
          asid: state_q.asid,
          is_global: leaf_global,
          size: leaf_size,
          ppn: pte_ppn,
          perm: leaf_perm
      };

  assign walk.busy = state_q.active;
  assign walk.stale = state_q.active && state_q.stale;
  assign walk.done = r_beat && live && !descend;
  assign walk.held = state_q.install_pending;
  assign walk.fault = state_q.install_pending ? FAULT_NONE : leaf_fault;
  assign walk.leaf = state_q.install_pending ? held_leaf : arrived_leaf;

  // NEXT PTE ADDRESS
  always_comb begin
    if (walk.start) begin
      table_level = walk.level;
      table_vpn   = walk.vpn;
      table_ppn   = walk.ppn;
    end else if (r_beat) begin
      table_level = state_q.level - 1'b1;
      table_vpn   = state_q.vpn;
      table_ppn   = pte_ppn;
    end else begin
      table_level = state_q.level;
      table_vpn   = state_q.vpn;
      table_ppn   = state_q.ppn;
    end
  end

  // The next AR leaves combinationally in the start cycle and in the cycle of the R beat,
  // so the AXI port registers it at that edge. A fence accepted in the same cycle holds it back.
  assign axi.walk_start = walk.start;
  assign axi.ar_valid = live && (walk.start || (r_beat && descend) || state_q.ar_pending);
  assign axi.ar_addr = {table_ppn, vpn_part(table_vpn, table_level), {PTE_BYTES_LOG2{1'b0}}};
  assign read_issued = axi.ar_valid && axi.ar_ready;

  // INSTALL REQUESTS
  assign held_leaf = '{
          vpn: state_q.vpn,
          asid: state_q.asid,
          is_global: state_q.is_global,
          size: state_q.size,
          ppn: state_q.ppn,
          perm: state_q.perm
      };

  assign install.stlb_valid = state_q.install_pending && !fence_accept;
  assign install.stlb_harts = state_q.harts;
  assign install.stlb_leaf = held_leaf;

  // The walk cache entry is built from the registers after the descent, so the PTE just read
  // sits one level above state_q.level and its PPN is the table now held.
  assign wc_key = (state_q.level == LEVEL_2M) ?
      {state_q.vpn[VPN_WIDTH-1:2*VPN_PART_WIDTH], {VPN_PART_WIDTH{1'b0}}} :
      state_q.vpn[VPN_WIDTH-1:VPN_PART_WIDTH];

  assign install.wc_valid = state_q.wc_pending && !fence_accept && (|walk.install_harts);
  assign install.wc_harts = walk.install_harts;
  assign install.wc_entry = '{
          level: (state_q.level == LEVEL_2M) ? WC_LEVEL2 : WC_LEVEL1,
          vpn: wc_key,
          asid: state_q.asid,
          is_global: state_q.is_global,
          ppn: state_q.ppn
      };

  // NEXT STATE
  always_comb begin
    state_d = state_q;
    state_d.wc_pending = 1'b0;

    // Walk start
    if (walk.start) begin
      state_d.active           = 1'b1;
      state_d.stale            = 1'b0;
      state_d.level            = walk.level;
      state_d.vpn              = walk.vpn;
      state_d.asid             = walk.asid;
      state_d.is_global        = walk.is_global;
      state_d.ppn              = walk.ppn;
      state_d.ar_pending       = !read_issued;
      state_d.read_outstanding = read_issued;
    end

    // Held AR taken
    if (state_q.ar_pending && read_issued) begin
      state_d.ar_pending       = 1'b0;
      state_d.read_outstanding = 1'b1;
    end

    // PTE arrives
    if (r_beat) begin
      state_d.read_outstanding = 1'b0;
      if (!live) begin
        state_d.active = 1'b0;
        state_d.stale  = 1'b0;
      end else if (descend) begin
        state_d.level            = table_level;
        state_d.ppn              = pte_ppn;
        state_d.is_global        = leaf_global;
        state_d.wc_pending       = 1'b1;
        state_d.ar_pending       = !read_issued;
        state_d.read_outstanding = read_issued;
      end else if ((leaf_fault == FAULT_NONE) && (|walk.install_harts)) begin
        state_d.install_pending = 1'b1;
        state_d.is_global       = leaf_global;
        state_d.size            = leaf_size;
        state_d.ppn             = pte_ppn;
        state_d.perm            = leaf_perm;
        state_d.harts           = walk.install_harts;
      end else begin
        state_d.active = 1'b0;
      end
    end

    // Install taken
    if (install.stlb_valid && install.stlb_ready) begin
      state_d.install_pending = 1'b0;
      state_d.active          = 1'b0;
    end

    // Fence accepted: drop what is not yet on the bus and wait for a read that is.
    if (fence_accept && state_q.active) begin
      state_d.ar_pending       = 1'b0;
      state_d.install_pending  = 1'b0;
      state_d.wc_pending       = 1'b0;
      state_d.read_outstanding = state_q.read_outstanding && !axi.r_valid;
      state_d.active           = state_q.read_outstanding && !axi.r_valid;
      state_d.stale            = state_q.read_outstanding && !axi.r_valid;
    end
  end

  // STATE REGISTERS
  // Reset must reach the gated flops, so the gate is open while rst_n is low.
  assign clock_enable = walk.start || state_q.active || !rst_n;

  bg_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (clock_enable),
      .test_enable(1'b0),
      .gated_clk  (gated_clk)
  );

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      state_q <= '0;
    end else begin
      state_q <= state_d;
    end
  end

endmodule

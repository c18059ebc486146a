// Fully associative cache of level-2 and level-1 non-leaf PTEs, ASID-tagged with a hart mask.
module bg_walk_cache
  import bg_pkg::*;
#(
    parameter int unsigned ENTRIES = 16,
    parameter int unsigned NUM_WALKERS = 2
) (
    input logic              clk,
    input logic              rst_n,
          bg_wc_probe_if.wc  probe,
          bg_install_if.wc   install[NUM_WALKERS],
          bg_inval_if.member inval
);

  localparam int unsigned ENTRY_INDEX_WIDTH = $clog2(ENTRIES);
  localparam int unsigned PLRU_WIDTH = ENTRIES - 1;
  localparam int unsigned KEY_WIDTH = 2 * VPN_PART_WIDTH;
  localparam logic [LEVEL_WIDTH-1:0] START_LEVEL_ROOT = 2'd2;
  localparam logic [LEVEL_WIDTH-1:0] START_LEVEL_1 = 2'd1;
  localparam logic [LEVEL_WIDTH-1:0] START_LEVEL_0 = 2'd0;

  if ((ENTRIES < 2) || ((1 << ENTRY_INDEX_WIDTH) != ENTRIES)) begin : g_bad_entries
    $error("bg_walk_cache: ENTRIES must be a power of two of at least 2");
  end

  // Key bits that take part in the match for an entry of this level.
  function automatic logic [KEY_WIDTH-1:0] key_mask(wc_level_e level);
    return (level == WC_LEVEL1) ? {KEY_WIDTH{1'b1}} :
        {{VPN_PART_WIDTH{1'b1}}, {VPN_PART_WIDTH{1'b0}}};
  endfunction

  // STATE
  logic      [   ENTRIES-1:0]                valid_q;
  wc_entry_t [   ENTRIES-1:0]                entry_q;
  logic      [   ENTRIES-1:0][NUM_HARTS-1:0] harts_q;
  logic      [PLRU_WIDTH-1:0]                plru_q;

  logic                                      staged_valid_q;
  wc_entry_t                                 staged_entry_q;
  logic      [ NUM_HARTS-1:0]                staged_harts_q;

  // FENCE ACCEPTANCE
  logic                                      accept_any;

  assign accept_any = |inval.accept;

  // INSTALL CAPTURE
  // Installs are registered before the compare because wc_valid comes late out of the PTE
  // checks. At most one is taken per cycle, and a second one in the same cycle is dropped.
  logic                                       offer_valid;
  wc_entry_t                                  offer_entry;
  logic      [  NUM_HARTS-1:0]                offer_harts;

  logic      [NUM_WALKERS-1:0]                walker_valid;
  wc_entry_t [NUM_WALKERS-1:0]                walker_entry;
  logic      [NUM_WALKERS-1:0][NUM_HARTS-1:0] walker_harts;

  for (genvar walker = 0; walker < NUM_WALKERS; walker++) begin : g_install_port
    assign walker_valid[walker] = install[walker].wc_valid;
    assign walker_entry[walker] = install[walker].wc_entry;
    assign walker_harts[walker] = install[walker].wc_harts;
  end

  always_comb begin
    offer_valid = 1'b0;
    offer_entry = '0;
    offer_harts = '0;
    for (int walker = NUM_WALKERS - 1; walker >= 0; walker--) begin
      if (walker_valid[walker] && (|walker_harts[walker])) begin
        offer_valid = 1'b1;
        offer_entry = walker_entry[walker];
        offer_harts = walker_harts[walker];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || inval.clear_all || accept_any) begin
      staged_valid_q <= 1'b0;
    end else begin
      staged_valid_q <= offer_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (offer_valid) begin
      staged_entry_q <= offer_entry;
      staged_harts_q <= offer_harts;
    end
  end

  // PROBE
  logic [          ENTRIES-1:0] level1_match;  // hart mask ignored
  logic [          ENTRIES-1:0] level2_match;
  logic [          ENTRIES-1:0] level1_hit;
  logic [          ENTRIES-1:0] level2_hit;
  logic [ENTRY_INDEX_WIDTH-1:0] level1_index;
  logic [ENTRY_INDEX_WIDTH-1:0] level2_index;
  logic [        KEY_WIDTH-1:0] probe_key;
  logic                         probe_touch;
  logic [ENTRY_INDEX_WIDTH-1:0] probe_touch_index;

  assign probe_key = probe.vpn[VPN_WIDTH-1-:KEY_WIDTH];

  always_comb begin
    level1_index = '0;
    level2_index = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      logic applies;
      logic key_equal;
      applies = valid_q[entry] && (entry_q[entry].is_global || (entry_q[entry].asid == probe.asid));
      key_equal = ((entry_q[entry].vpn ^ probe_key) & key_mask(entry_q[entry].level)) == '0;
      level1_match[entry] = applies && key_equal && (entry_q[entry].level == WC_LEVEL1);
      level2_match[entry] = applies && key_equal && (entry_q[entry].level == WC_LEVEL2);
      level1_hit[entry] = probe.valid && level1_match[entry] && harts_q[entry][probe.hart];
      level2_hit[entry] = probe.valid && level2_match[entry] && harts_q[entry][probe.hart];
      if (level1_hit[entry]) begin
        level1_index = ENTRY_INDEX_WIDTH'(entry);
      end
      if (level2_hit[entry]) begin
        level2_index = ENTRY_INDEX_WIDTH'(entry);
      end
    end

    probe.hit = (|level1_hit) || (|level2_hit);
    probe_touch = probe.hit;
    probe_touch_index = (|level1_hit) ? level1_index : level2_index;
    probe.start_level  = (|level1_hit) ? START_LEVEL_0 :
        (|level2_hit) ? START_LEVEL_1 : START_LEVEL_ROOT;
    probe.start_ppn = probe.hit ? entry_q[probe_touch_index].ppn : '0;
    probe.start_global = probe.hit && entry_q[probe_touch_index].is_global;
    probe.start_harts = probe.hit ? harts_q[probe_touch_index] : '1;
  end

  // INSTALL MERGE
  logic                         install_write;
  logic [          ENTRIES-1:0] install_overlap;
  logic [          ENTRIES-1:0] install_identical;
  logic [ENTRY_INDEX_WIDTH-1:0] install_index;
  logic                         install_found_identical;
  logic [ENTRY_INDEX_WIDTH-1:0] plru_victim;

  assign install_write = staged_valid_q && !accept_any && !inval.clear_all;

  always_comb begin
    logic                         found_overlap;
    logic                         found_invalid;
    logic [ENTRY_INDEX_WIDTH-1:0] identical_index;
    logic [ENTRY_INDEX_WIDTH-1:0] overlap_index;
    logic [ENTRY_INDEX_WIDTH-1:0] invalid_index;

    install_found_identical = 1'b0;
    found_overlap           = 1'b0;
    found_invalid           = 1'b0;
    identical_index         = '0;
    overlap_index           = '0;
    invalid_index           = '0;

    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      install_overlap[entry] = valid_q[entry] &&
          (entry_q[entry].level == staged_entry_q.level) &&
          (((entry_q[entry].vpn ^ staged_entry_q.vpn) & key_mask(staged_entry_q.level)) == '0) &&
          (entry_q[entry].is_global || staged_entry_q.is_global ||
           (entry_q[entry].asid == staged_entry_q.asid));
      // Overlap holds the ASID test, so two global entries are identical under any ASID.
      install_identical[entry] = install_overlap[entry] &&
          (entry_q[entry].is_global == staged_entry_q.is_global) &&
          (entry_q[entry].ppn == staged_entry_q.ppn);
      if (install_identical[entry]) begin
        install_found_identical = 1'b1;
        identical_index         = ENTRY_INDEX_WIDTH'(entry);
      end
      if (install_overlap[entry]) begin
        found_overlap = 1'b1;
        overlap_index = ENTRY_INDEX_WIDTH'(entry);
      end
      if (!valid_q[entry]) begin
        found_invalid = 1'b1;
        invalid_index = ENTRY_INDEX_WIDTH'(entry);
      end
    end

    if (install_found_identical) begin
      install_index = identical_index;
    end else if (found_overlap) begin
      install_index = overlap_index;
    end else if (found_invalid) begin
      install_index = invalid_index;
    end else begin
      install_index = plru_victim;
    end
  end

  // REPLACEMENT
  // The probe touch is applied ahead of the install touch, and the victim comes from the
  // registered state.
  logic [       PLRU_WIDTH-1:0] plru_after_probe;
  logic [       PLRU_WIDTH-1:0] plru_next;
  logic [ENTRY_INDEX_WIDTH-1:0] victim_unused;
  logic [ENTRY_INDEX_WIDTH-1:0] probe_victim_unused;
  logic [       PLRU_WIDTH-1:0] plru_state_unused;

  bg_plru_logic #(
      .WAYS(ENTRIES)
  ) u_plru_victim (
      .state      (plru_q),
      .touch_valid(1'b0),
      .touch_way  ('0),
      .state_next (plru_state_unused),
      .victim     (plru_victim)
  );

  bg_plru_logic #(
      .WAYS(ENTRIES)
  ) u_plru_probe (
      .state      (plru_q),
      .touch_valid(probe_touch),
      .touch_way  (probe_touch_index),
      .state_next (plru_after_probe),
      .victim     (probe_victim_unused)
  );

  bg_plru_logic #(
      .WAYS(ENTRIES)
  ) u_plru_install (
      .state      (plru_after_probe),
      .touch_valid(install_write),
      .touch_way  (install_index),
      .state_next (plru_next),
      .victim     (victim_unused)
  );

  // FENCE CLEARS
  logic [ENTRIES-1:0] fence_drop;

  always_comb begin
    fence_drop = '0;
    for (int unsigned hart = 0; hart < NUM_HARTS; hart++) begin
      if (inval.accept[hart] && !inval.use_vaddr[hart]) begin
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          if (!inval.use_asid[hart] ||
              (!entry_q[entry].is_global && (entry_q[entry].asid == inval.asid[hart]))) begin
            fence_drop[entry] = 1'b1;
          end
        end
      end
    end
  end

  // ENTRY UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n || inval.clear_all) begin
      valid_q <= '0;
      plru_q  <= '0;
    end else begin
      plru_q <= plru_next;
      if (accept_any) begin
        valid_q <= valid_q & ~fence_drop;
      end else if (install_write) begin
        valid_q <= (valid_q & ~install_overlap) | (ENTRIES'(1) << install_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (install_write) begin
      entry_q[install_index] <= staged_entry_q;
      harts_q[install_index] <= staged_harts_q |
          (install_found_identical ? harts_q[install_index] : '0);
    end
  end

endmodule

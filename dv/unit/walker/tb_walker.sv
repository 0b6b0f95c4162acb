// Walker step unit against a reference step written from the privileged spec
module tb_walker;
  import gdt_pkg::*;

  localparam int unsigned MaxCycles = 40000;

  // PTE kinds the generator draws from
  typedef enum int {
    KindPointer,
    KindLeaf,
    KindInvalid,
    KindWriteOnly,
    KindReserved,
    KindPointerAdu,
    KindPointerLast,
    KindMisaligned,
    KindNoAccessed,
    KindNoDirty,
    KindBusError,
    NumKinds
  } pte_kind_e;

  typedef struct {
    ctx_id_t               ctx;
    bit                    fault;
    cause_e                cause;
    bit                    leaf;
    logic [LevelWidth-1:0] level;
    pa_t                   next_addr;
    ppn_t                  ppn;
    perm_t                 perm;
    bit                    is_global;
  } expect_t;

  logic                     clk;
  logic                     rst_n;

  logic                     step_valid;
  ctx_id_t                  step_ctx;
  logic    [      XLEN-1:0] step_pte;
  logic                     step_error;
  logic    [LevelWidth-1:0] step_level;
  vpn_t                     step_vpn;
  logic                     step_needs_d;

  logic                     done_valid;
  ctx_id_t                  done_ctx;
  logic                     done_leaf;
  logic                     done_fault;
  cause_e                   done_cause;
  logic    [LevelWidth-1:0] done_level;
  pa_t                      done_next_addr;
  ppn_t                     done_ppn;
  perm_t                    done_perm;
  logic                     done_global;

  gdt_walker dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .step_valid_i    (step_valid),
      .step_ctx_i      (step_ctx),
      .step_pte_i      (step_pte),
      .step_error_i    (step_error),
      .step_level_i    (step_level),
      .step_vpn_i      (step_vpn),
      .step_needs_d_i  (step_needs_d),
      .done_valid_o    (done_valid),
      .done_ctx_o      (done_ctx),
      .done_leaf_o     (done_leaf),
      .done_fault_o    (done_fault),
      .done_cause_o    (done_cause),
      .done_level_o    (done_level),
      .done_next_addr_o(done_next_addr),
      .done_ppn_o      (done_ppn),
      .done_perm_o     (done_perm),
      .done_global_o   (done_global)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference step
  // ---------------------------------------------------------------------------
  function automatic expect_t reference(ctx_id_t ctx, logic [63:0] pte, bit bus_error, int level,
                                        vpn_t vpn, bit needs_d);
    expect_t         e;
    bit              leaf;
    bit              bad;
    longint unsigned ppn;
    longint unsigned page_pages;

    e          = '{default: '0};
    e.ctx      = ctx;
    ppn        = pte[53:10];
    leaf       = pte[1] || pte[3];
    bad        = 0;
    page_pages = 64'd1 << (9 * level);

    if (!pte[0]) bad = 1;
    if (pte[2] && !pte[1]) bad = 1;
    if (pte[63:54] != 0) bad = 1;
    if (leaf) begin
      if (ppn % page_pages != 0) bad = 1;
      if (!pte[6]) bad = 1;
      if (needs_d && !pte[7]) bad = 1;
    end else begin
      if (level == 0) bad = 1;
      if (pte[7] || pte[6] || pte[4]) bad = 1;
    end

    e.fault = bus_error || bad;
    e.cause = bus_error ? CauseLoadAccess : CauseLoadPage;
    e.leaf = leaf;
    e.is_global = pte[5];
    e.perm = '{r: pte[1], w: pte[2], x: pte[3], u: pte[4], a: pte[6], d: pte[7]};
    if (leaf) begin
      e.level = level;
      e.ppn   = ppn;
      // a 512 GiB page comes back as the 1 GiB page holding the VPN
      if (level == 3) e.ppn = (ppn >> 27 << 27) | (longint'(vpn) & 64'h7fc0000);
    end else begin
      e.level     = level - 1;
      e.next_addr = (ppn << 12) + ((longint'(vpn) >> (9 * (level - 1))) & 511) * 8;
    end
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // PTE generator
  // ---------------------------------------------------------------------------
  function automatic logic [43:0] random_ppn();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [43:0] aligned_ppn(int level);
    logic [43:0] ppn;
    ppn = random_ppn();
    for (int i = 0; i < 9 * level; i++) ppn[i] = 1'b0;
    return ppn;
  endfunction

  // A clean PTE of the given kind: V set, reserved bits clear, and for a
  // leaf A set, D set when needed and the PPN aligned to the level.
  function automatic logic [63:0] make_pte(pte_kind_e kind, int level, bit needs_d);
    logic [63:0] pte;
    logic [ 2:0] rwx;
    pte      = '0;
    pte[0]   = 1'b1;
    pte[5]   = $urandom_range(0, 1);
    pte[9:8] = $urandom_range(0, 3);
    do rwx = $urandom_range(1, 7); while (rwx[1] && !rwx[0]);
    case (kind)
      KindPointer, KindPointerAdu, KindPointerLast: begin
        pte[53:10] = random_ppn();
        if (kind == KindPointerAdu) begin
          case ($urandom_range(
              0, 2
          ))
            0: pte[4] = 1'b1;
            1: pte[6] = 1'b1;
            default: pte[7] = 1'b1;
          endcase
        end
      end
      default: begin
        pte[3:1]   = {rwx[2], rwx[1], rwx[0]};
        pte[4]     = $urandom_range(0, 1);
        pte[6]     = 1'b1;
        pte[7]     = needs_d ? 1'b1 : 1'($urandom_range(0, 1));
        pte[53:10] = aligned_ppn(level);
      end
    endcase
    case (kind)
      KindInvalid:   pte[0] = 1'b0;
      KindWriteOnly: begin
        pte[1] = 1'b0;
        pte[2] = 1'b1;
      end
      KindReserved:  pte[$urandom_range(54, 63)] = 1'b1;
      KindMisaligned: pte[10 + $urandom_range(0, 9 * level - 1)] = 1'b1;
      KindNoAccessed: pte[6] = 1'b0;
      KindNoDirty:    pte[7] = 1'b0;
      default: ;
    endcase
    return pte;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and checks
  // ---------------------------------------------------------------------------
  expect_t expected  [       $];
  int      kind_count[NumKinds];
  int      leaf_count[       4];
  int      checked;
  int      cycle;

  task automatic drive_one();
    pte_kind_e kind;
    int        level;
    bit        needs_d;
    kind  = pte_kind_e'($urandom_range(0, NumKinds - 1));
    level = $urandom_range(0, 3);
    if (kind == KindPointerLast) level = 0;
    if (kind == KindMisaligned && level == 0) level = $urandom_range(1, 3);
    if (kind == KindPointer && level == 0) level = $urandom_range(1, 3);
    needs_d = (kind == KindNoDirty) ? 1'b1 : 1'($urandom_range(0, 1));

    step_valid   <= 1'b1;
    step_ctx     <= ctx_id_t'($urandom());
    step_pte     <= make_pte(kind, level, needs_d);
    step_error   <= (kind == KindBusError);
    step_level   <= level;
    step_vpn     <= vpn_t'({$urandom(), $urandom()});
    step_needs_d <= needs_d;
    kind_count[kind]++;
  endtask

  always @(posedge clk) begin
    if (rst_n && step_valid) begin
      expected.push_back(reference(
                         step_ctx, step_pte, step_error, step_level, step_vpn, step_needs_d));
    end
  end

  always @(posedge clk) begin
    if (rst_n && done_valid) begin
      expect_t e;
      if (expected.size() == 0) begin
        $error("outcome with nothing expected");
      end else begin
        e = expected.pop_front();
        if (done_ctx != e.ctx || done_fault != e.fault) begin
          $error("ctx %0d fault %0d, expected ctx %0d fault %0d", done_ctx, done_fault, e.ctx,
                 e.fault);
        end else if (e.fault) begin
          if (done_cause != e.cause) $error("cause %0d, expected %0d", done_cause, e.cause);
        end else if (done_leaf != e.leaf || done_level != e.level) begin
          $error("leaf %0d level %0d, expected leaf %0d level %0d", done_leaf, done_level, e.leaf,
                 e.level);
        end else if (e.leaf) begin
          if (done_ppn != e.ppn || done_perm != e.perm || done_global != e.is_global) begin
            $error("leaf ppn %h perm %b g %0d, expected %h %b %0d", done_ppn, done_perm,
                   done_global, e.ppn, e.perm, e.is_global);
          end
          leaf_count[e.level]++;
        end else if (done_next_addr != e.next_addr || done_global != e.is_global) begin
          $error("next %h g %0d, expected %h %0d", done_next_addr, done_global, e.next_addr,
                 e.is_global);
        end
        checked++;
      end
    end
  end

  initial begin
    int steps;
    if (!$value$plusargs("STEPS=%d", steps)) steps = 20000;
    rst_n      = 1'b0;
    step_valid = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int i = 0; i < steps; i++) begin
      if ($urandom_range(0, 3) == 0) step_valid <= 1'b0;
      else drive_one();
      @(posedge clk);
    end
    step_valid <= 1'b0;
    repeat (4) @(posedge clk);

    if (expected.size() != 0) $error("%0d steps never came back", expected.size());
    for (int k = 0; k < NumKinds; k++) begin
      if (kind_count[k] == 0) $error("PTE kind %s never drawn", pte_kind_e'(k));
    end
    for (int l = 0; l < 4; l++) begin
      if (leaf_count[l] == 0) $error("no good leaf at level %0d", l);
    end
    $display("checked %0d steps, good leaves by level %0d %0d %0d %0d", checked, leaf_count[0],
             leaf_count[1], leaf_count[2], leaf_count[3]);
    if (checked < steps / 2) $error("only %0d steps checked", checked);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > MaxCycles) $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

endmodule

// Random traffic through one invalidation switch against a scoreboard
module tb_switch;
  import gdt_pkg::*;

  parameter int unsigned RatioParent = 12;
  parameter int unsigned RatioLeft   = 5;
  parameter int unsigned RatioRight  = 7;

  localparam logic [MaxLeaves-1:0] LeftLeaves  = 10'b00_0001_1111;
  localparam logic [MaxLeaves-1:0] RightLeaves = 10'b00_1110_0000;
  localparam int unsigned NumPorts   = 3;
  localparam int unsigned PortParent = 0;
  localparam int unsigned PortLeft   = 1;
  localparam int unsigned PortRight  = 2;
  localparam int unsigned MaxLoad    = (1 << CountWidth) - 1;
  localparam int unsigned PhaseCycles = 400;
  localparam int unsigned Watchdog   = 200;

  logic clk;
  logic rst_n;

  logic [2:0][CountWidth-1:0] count_load;
  logic      [NumPorts-1:0]   in_valid;
  logic      [NumPorts-1:0]   in_ready;
  inv_flit_t [NumPorts-1:0]   in_flit;
  logic      [NumPorts-1:0]   out_valid;
  logic      [NumPorts-1:0]   out_ready;
  inv_flit_t [NumPorts-1:0]   out_flit;

  gdt_inv_switch #(
    .LeftLeaves (LeftLeaves),
    .RightLeaves(RightLeaves),
    .RatioParent(RatioParent),
    .RatioLeft  (RatioLeft),
    .RatioRight (RatioRight)
  ) u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .count_load_i (count_load),
    .down_valid_i (in_valid[PortParent]),
    .down_ready_o (in_ready[PortParent]),
    .down_flit_i  (in_flit[PortParent]),
    .up_valid_o   (out_valid[PortParent]),
    .up_ready_i   (out_ready[PortParent]),
    .up_flit_o    (out_flit[PortParent]),
    .left_valid_o (out_valid[PortLeft]),
    .left_ready_i (out_ready[PortLeft]),
    .left_flit_o  (out_flit[PortLeft]),
    .left_valid_i (in_valid[PortLeft]),
    .left_ready_o (in_ready[PortLeft]),
    .left_flit_i  (in_flit[PortLeft]),
    .right_valid_o(out_valid[PortRight]),
    .right_ready_i(out_ready[PortRight]),
    .right_flit_o (out_flit[PortRight]),
    .right_valid_i(in_valid[PortRight]),
    .right_ready_o(in_ready[PortRight]),
    .right_flit_i (in_flit[PortRight])
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reference routing and arbitration roles
  function automatic logic [NumPorts-1:0] route(int unsigned src, inv_flit_t flit);
    logic [NumPorts-1:0] dests;
    logic to_left;
    logic to_right;
    dests    = '0;
    to_left  = flit.leaf < MaxLeaves && LeftLeaves[flit.leaf];
    to_right = flit.leaf < MaxLeaves && RightLeaves[flit.leaf];
    case (src)
      PortParent: begin
        if (flit.kind == FlitScope) dests = 3'b110;
        else if (to_left)           dests[PortLeft] = 1'b1;
        else                        dests[PortRight] = 1'b1;
      end
      PortLeft: begin
        if (flit.kind == FlitFrame && to_right) dests[PortRight] = 1'b1;
        else                                    dests[PortParent] = 1'b1;
      end
      default: begin
        if (flit.kind == FlitFrame && to_left) dests[PortLeft] = 1'b1;
        else                                   dests[PortParent] = 1'b1;
      end
    endcase
    return dests;
  endfunction

  function automatic int unsigned ratio_of(int unsigned port);
    case (port)
      PortParent: return RatioParent;
      PortLeft:   return RatioLeft;
      default:    return RatioRight;
    endcase
  endfunction

  // The stronger of the two inputs of an output; a tie goes to the lower port
  function automatic int unsigned strong_of(int unsigned o, output int unsigned weaker);
    int unsigned a;
    int unsigned b;
    a = (o == PortParent) ? PortLeft : PortParent;
    b = (o == PortRight) ? PortLeft : PortRight;
    if (ratio_of(a) >= ratio_of(b)) begin
      weaker = b;
      return a;
    end
    weaker = a;
    return b;
  endfunction

  // Stimulus
  int unsigned serial;
  int unsigned send_pct [NumPorts];
  int unsigned ready_pct [NumPorts];
  bit          drain;

  function automatic inv_flit_t make_flit(int unsigned src);
    inv_flit_t flit;
    flit              = '0;
    flit.epoch        = epoch_t'($urandom);
    flit.last         = 1'($urandom);
    flit.scope.kind   = scope_kind_e'($urandom_range(0, 6));
    flit.scope.asid   = asid_t'($urandom);
    flit.scope.vmid   = vmid_t'($urandom);
    flit.scope.vpn    = {4'(src), 32'(serial)};
    serial++;
    if (src == PortParent) begin
      flit.kind = ($urandom_range(0, 99) < 70) ? FlitScope : FlitFrame;
      flit.leaf = leaf_id_t'($urandom_range(0, 7));
    end else begin
      flit.kind = ($urandom_range(0, 99) < 60) ? FlitAck : FlitFrame;
      flit.leaf = leaf_id_t'($urandom_range(0, 15));
    end
    return flit;
  endfunction

  logic [NumPorts-1:0] taken;

  always @(posedge clk) taken <= in_valid & in_ready;

  always @(negedge clk) begin
    for (int unsigned i = 0; i < NumPorts; i++) begin
      // a sender holds its flit until taken
      if (!rst_n) begin
        in_valid[i] = 1'b0;
      end else if (!in_valid[i] || taken[i]) begin
        if (!drain && $urandom_range(0, 99) < send_pct[i]) begin
          in_valid[i] = 1'b1;
          in_flit[i]  = make_flit(i);
        end else begin
          in_valid[i] = 1'b0;
        end
      end
      out_ready[i] = drain || ($urandom_range(0, 99) < ready_pct[i]);
    end
  end

  // Scoreboard
  // expected[src][dst] holds the flits owed from each input to each output
  // in order, and owed[src] the outputs the flit in that buffer still needs.
  inv_flit_t           expected [NumPorts][NumPorts][$];
  logic [NumPorts-1:0] owed [NumPorts];
  int unsigned         lost [NumPorts];         // competitions the weaker input lost in a row
  int unsigned         strong_lost [NumPorts];
  int unsigned         delivered;
  int unsigned         competitions [NumPorts];
  int unsigned         weak_wins [NumPorts];
  int unsigned         max_lost [NumPorts];
  int unsigned         idle_cycles;

  task automatic clear_model();
    for (int unsigned s = 0; s < NumPorts; s++) begin
      owed[s]        = '0;
      lost[s]        = 0;
      strong_lost[s] = 0;
      for (int unsigned d = 0; d < NumPorts; d++) expected[s][d].delete();
    end
  endtask

  int unsigned errors;

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_model();
    end else begin
      logic [NumPorts-1:0] owed_before [NumPorts];
      owed_before = owed;
      idle_cycles++;

      // outputs: valid exactly when a copy is owed, and only owed flits leave
      for (int unsigned o = 0; o < NumPorts; o++) begin
        bit any_owed;
        int unsigned weaker;
        int unsigned stronger;
        any_owed = 0;
        for (int unsigned s = 0; s < NumPorts; s++) any_owed |= owed[s][o];
        if (out_valid[o] !== any_owed) begin
          fail($sformatf("output %0d valid %b, model owes %b", o, out_valid[o], any_owed));
        end
        if (out_valid[o] && out_ready[o]) begin
          int unsigned src;
          inv_flit_t   want;
          src = int'(out_flit[o].scope.vpn[35:32]);
          if (src >= NumPorts || expected[src][o].size() == 0) begin
            fail($sformatf("output %0d: unexpected flit %h", o, out_flit[o]));
          end else begin
            want = expected[src][o].pop_front();
            if (out_flit[o] !== want) begin
              fail($sformatf("output %0d from %0d: got %h, expected %h", o, src, out_flit[o], want));
            end
            if (!owed[src][o]) fail($sformatf("output %0d: input %0d owed nothing", o, src));
            owed[src][o] = 1'b0;
            delivered++;
            idle_cycles = 0;
          end

          // weaker-input bound, counted in competitions
          stronger = strong_of(o, weaker);
          if (owed_before[stronger][o] && owed_before[weaker][o]) begin
            begin
              competitions[o]++;
              if (src == stronger) begin
                if (lost[o] >= count_load[o]) begin
                  fail($sformatf("output %0d: weaker input %0d lost %0d competitions, load %0d",
                         o, weaker, lost[o] + 1, count_load[o]));
                end
                lost[o]++;
                strong_lost[o] = 0;
                if (lost[o] > max_lost[o]) max_lost[o] = lost[o];
              end else begin
                weak_wins[o]++;
                lost[o] = 0;
                strong_lost[o]++;
                if (strong_lost[o] > 1) fail($sformatf("output %0d: stronger input lost twice", o));
              end
            end
          end
        end
      end

      // inputs
      for (int unsigned s = 0; s < NumPorts; s++) begin
        if (in_valid[s] && in_ready[s]) begin
          logic [NumPorts-1:0] dests;
          if (owed[s] != '0) fail($sformatf("input %0d accepted a flit while %b still owed", s, owed[s]));
          dests   = route(s, in_flit[s]);
          owed[s] = dests;
          for (int unsigned d = 0; d < NumPorts; d++) begin
            if (dests[d]) expected[s][d].push_back(in_flit[s]);
          end
        end
      end

      if (idle_cycles > Watchdog && !drain) $fatal(1, "watchdog: nothing delivered for %0d cycles",
                                                   idle_cycles);
    end
  end

  // Phases: every counter load on every output, each with its own traffic
  // mix and backpressure
  task automatic run_phase(int unsigned phase);
    @(negedge clk);
    for (int unsigned o = 0; o < NumPorts; o++) begin
      count_load[o] = CountWidth'(((phase + 5 * o) % MaxLoad) + 1);
      send_pct[o]   = (phase % 3 == 0) ? 100 : $urandom_range(30, 100);
      ready_pct[o]  = (phase % 4 == 0) ? 100 : $urandom_range(40, 100);
    end
    repeat (PhaseCycles) @(posedge clk);
  endtask

  initial begin
    int unsigned phases;
    bit          mid_reset;
    phases = 2 * MaxLoad;
    mid_reset = $test$plusargs("RESET");
    for (int unsigned i = 0; i < NumPorts; i++) begin
      in_valid[i]     = 1'b0;
      in_flit[i]      = '0;
      out_ready[i]    = 1'b0;
      count_load[i]   = CountWidth'(1);
      competitions[i] = 0;
      weak_wins[i]    = 0;
      max_lost[i]     = 0;
      send_pct[i]     = 0;
      ready_pct[i]    = 100;
    end
    serial      = 0;
    errors      = 0;
    delivered   = 0;
    idle_cycles = 0;
    drain       = 0;
    // a falling edge, so the asynchronous reset acts whatever the start state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned p = 0; p < phases; p++) begin
      run_phase(p);
      if (mid_reset && p % 5 == 2) begin
        #2 rst_n = 1'b0;
        repeat (2) @(posedge clk);
        #1 rst_n = 1'b1;
      end
    end

    drain = 1;
    repeat (20) @(posedge clk);
    for (int unsigned s = 0; s < NumPorts; s++) begin
      for (int unsigned d = 0; d < NumPorts; d++) begin
        if (expected[s][d].size() != 0) begin
          fail($sformatf("%0d flits from input %0d never reached output %0d", expected[s][d].size(), s, d));
        end
      end
    end
    for (int unsigned o = 0; o < NumPorts; o++) begin
      $display("output %0d: %0d competitions, %0d won by the weaker input, longest wait %0d",
               o, competitions[o], weak_wins[o], max_lost[o]);
      if (competitions[o] < 100) fail($sformatf("output %0d saw too few competitions", o));
    end
    $display("%0d flits delivered", delivered);
    if (delivered < 1000) fail($sformatf("too little traffic"));
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule

// ============================================================================
// jl2_ref_pkg.sv : reference model imports and home memory hook
// ============================================================================
package jl2_ref_pkg;

  // --------------------------------------------------------------------------
  // Core request model
  // --------------------------------------------------------------------------
  import "DPI-C" function void jl2_ref_reset();
  import "DPI-C" function int jl2_ref_need_seed(input longint line);
  import "DPI-C" function void jl2_ref_seed_line(
    input longint line,
    input bit [511:0] data
  );
  import "DPI-C" function void jl2_ref_accept(
    input int             cache,
    input int             id,
    input int             op,
    input longint         addr,
    input int             size,
    input bit     [255:0] wdata,
    input bit     [ 31:0] wstrb,
    input int             amo,
    input longint         cycle
  );
  import "DPI-C" function int jl2_ref_respond(
    input int             cache,
    input int             id,
    input int             status,
    input int             beat,
    input int             last,
    input bit     [255:0] data,
    input longint         cycle
  );
  import "DPI-C" function int jl2_ref_check_mem(
    input longint line,
    input bit [511:0] data,
    input longint cycle
  );
  import "DPI-C" function int jl2_ref_check_mem_line(
    input longint line,
    input bit [511:0] data,
    input longint cycle
  );
  import "DPI-C" function void jl2_ref_notice(
    input int     cache,
    input longint line,
    input longint cycle
  );
  import "DPI-C" function int jl2_ref_finish(input longint cycle);
  import "DPI-C" function int jl2_ref_errors();
  import "DPI-C" function longint jl2_ref_stat(input int which);

  // --------------------------------------------------------------------------
  // Ownership check
  // --------------------------------------------------------------------------
  import "DPI-C" function int jl2_coh_register(
    input string path,
    input int    node,
    input int    set_w,
    input int    ways,
    input int    line_w
  );
  import "DPI-C" function void jl2_coh_reset(
    input int     handle,
    input longint cycle
  );
  import "DPI-C" function void jl2_coh_tick(input longint cycle);
  import "DPI-C" function void jl2_coh_tag_write(
    input int              handle,
    input longint          cycle,
    input int              set,
    input bit     [1023:0] row
  );
  import "DPI-C" function void jl2_coh_victims(
    input int             handle,
    input longint         cycle,
    input bit     [ 31:0] valid,
    input bit     [511:0] line_flat,
    input bit     [ 31:0] state_flat,
    input int             victims
  );
  import "DPI-C" function void jl2_coh_queue(
    input int             handle,
    input longint         cycle,
    input bit     [ 31:0] valid,
    input bit     [511:0] line_flat,
    input int             depth
  );
  import "DPI-C" function int jl2_coh_line_state(
    input int     node,
    input longint line
  );
  import "DPI-C" function int jl2_coh_finish(input longint cycle);
  import "DPI-C" function int jl2_coh_errors();
  import "DPI-C" function int jl2_coh_caches();
  import "DPI-C" function longint jl2_coh_checks();

  // Invalidation-queue mirror of one cache, by node number
  import "DPI-C" function int jl2_coh_iq_count(input int node);
  import "DPI-C" function int jl2_coh_iq_peak(input int node);
  import "DPI-C" function int jl2_coh_iq_fills(input int node);
  import "DPI-C" function int jl2_coh_iq_holds(
    input int     node,
    input longint line
  );
  import "DPI-C" function void jl2_coh_iq_clear();

  // Statistic selectors of jl2_ref_stat
  localparam int StatReads = 0;
  localparam int StatWrites = 1;
  localparam int StatAmos = 2;
  localparam int StatScOk = 3;
  localparam int StatScFail = 4;
  localparam int StatStale = 5;
  localparam int StatFences = 6;
  localparam int StatDeferred = 7;
  localparam int StatPruned = 8;
  localparam int StatMemWords = 9;
  localparam int StatLoads = 10;
  localparam int StatWindows = 11;
  localparam int StatPartialI = 16;
  localparam int StatPartialS = 17;
  localparam int StatPartialE = 18;
  localparam int StatPartialO = 19;
  localparam int StatPartialM = 20;

  // --------------------------------------------------------------------------
  // Home memory hook
  // --------------------------------------------------------------------------
  // The testbench hands in a reader of the home memory, so the scoreboard can
  // seed the model on the first access to a line after reset.
  // verilator lint_off DECLFILENAME  // the hook class belongs with the model imports
  virtual class home_reader;
    // verilator lint_off UNUSEDSIGNAL  // prototype only
    pure virtual function bit [511:0] read_line(input longint line);
    // verilator lint_on UNUSEDSIGNAL
  endclass
  // verilator lint_on DECLFILENAME

  home_reader home;

  // Cleared by tests that feed the caches data no write produced
  bit sb_enable = 1'b1;

  function automatic void seed_line(input longint line);
    if (home == null) begin
      $error("jl2_ref_pkg: no home memory reader, the model cannot be seeded");
      return;
    end
    jl2_ref_seed_line(line, home.read_line(line));
  endfunction

  function automatic void print_stats(input string tag);
    $display(
        "%s model: %0d byte reads, %0d byte writes, %0d AMOs, SC %0d ok %0d failed, %0d stale reads, %0d fences, %0d errors",
        tag, jl2_ref_stat(StatReads), jl2_ref_stat(StatWrites), jl2_ref_stat(StatAmos),
        jl2_ref_stat(StatScOk), jl2_ref_stat(StatScFail), jl2_ref_stat(StatStale), jl2_ref_stat(
        StatFences), jl2_ref_errors());
    $display("%s model: %0d reads settled late, %0d writes retired, %0d memory bytes checked", tag,
             jl2_ref_stat(StatDeferred), jl2_ref_stat(StatPruned), jl2_ref_stat(StatMemWords));
    $display("%s model: %0d loads checked, %0d stale windows opened", tag, jl2_ref_stat(StatLoads),
             jl2_ref_stat(StatWindows));
  endfunction

  // Settles reads still waiting, runs the last ownership check and returns
  // every model error; a build without the bound monitors counts as failed.
  function automatic int end_of_test(input longint cycle, input int caches);
    int errs;
    errs = jl2_ref_finish(cycle) + jl2_coh_finish(cycle);
    if (jl2_coh_caches() != caches) begin
      $display("REF ERROR: %0d of %0d caches report to the ownership check", jl2_coh_caches(),
               caches);
      errs++;
    end
    print_stats("reference");
    $display("ownership check: %0d caches, %0d line checks, %0d errors", jl2_coh_caches(),
             jl2_coh_checks(), jl2_coh_errors());
    return errs;
  endfunction

endpackage

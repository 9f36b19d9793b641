// Engine testbench on the default build, with decode cycles summed per K and early-termination setting
module tb_engine_figures;
  import hnd_pkg::*;

  tb_engine #(
      .FastNodes(1'b1),
      .EarlyTerm(1'b1)
  ) u_tb ();

  typedef struct {
    bit     et;
    int     k;
    int     n;
    longint start;
  } load_t;

  load_t  loads     [$];
  longint cycle = 0;

  // Sums per K, index 1 with early termination on
  longint rtl_cycles[int] [2];
  longint own_cycles[int] [2];
  int     jobs      [int] [2];
  int     early     [int] [2];
  int     code_n    [int];

  // Loads and the done beat of each job; the runs have no abort or reset, so jobs finish in order
  always @(posedge u_tb.clk) begin
    cycle++;
    if (u_tb.rst_n && u_tb.abort) $fatal(1, "the cycle figures need runs without aborts");
    if (u_tb.load_done) begin
      loads.push_back('{et: u_tb.et_enable, k: int'(u_tb.load_job.job.k),
                      n: 1 << u_tb.load_job.n_log, start: cycle});
    end
    if (u_tb.res_valid && u_tb.res_ready && u_tb.res.kind == ResDone) begin
      load_t load;
      if (loads.size() == 0) $fatal(1, "done beat with no load");
      load = loads.pop_front();
      if (!jobs.exists(load.k)) begin
        jobs[load.k] = '{0, 0};
        early[load.k] = '{0, 0};
        rtl_cycles[load.k] = '{0, 0};
        own_cycles[load.k] = '{0, 0};
      end
      code_n[load.k] = load.n;
      jobs[load.k][load.et]++;
      early[load.k][load.et] += int'(u_tb.res.early);
      rtl_cycles[load.k][load.et] += longint'(u_tb.res.cycles);
      own_cycles[load.k][load.et] += cycle - load.start;
    end
  end

  // One line a K: jobs, early ends and cycle sums with early termination off, then on. The
  // engine's own count is the cycles field of the result; ours runs from load_done to the done beat.
  final begin
    foreach (jobs[k]) begin
      $display(
          "figures: cycles k %0d n %0d off jobs %0d early %0d rtl %0d own %0d on jobs %0d early %0d rtl %0d own %0d",
          k, code_n[k], jobs[k][0], early[k][0], rtl_cycles[k][0], own_cycles[k][0], jobs[k][1],
          early[k][1], rtl_cycles[k][1], own_cycles[k][1]);
    end
  end

endmodule

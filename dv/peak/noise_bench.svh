// Noise estimator bench

// Reference model
import "DPI-C" function void pm_stat_set(
  input int h,
  input int s,
  input int unsigned t
);
import "DPI-C" function void pm_noise_restart(input int c);
import "DPI-C" function int pm_noise_update(
  input int c,
  input int exclusion,
  input int unsigned floor_value,
  input int shift,
  input int xi_cpre,
  input int xi_cuw
);
import "DPI-C" function int pm_noise_valid(input int c);
import "DPI-C" function int unsigned pm_noise(input int c);
import "DPI-C" function int unsigned pm_scale(
  input int unsigned n,
  input int factor
);

// Clock and reset
logic clk;
logic rst_n;

initial clk = 1'b0;
always #1 clk = ~clk;

// Unit ports
carrier_cfg_t cfg       [NUM_CARRIERS];
global_cfg_t  glb;
logic         restart   [NUM_CARRIERS];
job_evt_t     job_evt;
stat_t        stat;
job_mark_t    job_end;
job_mark_t    job_abort;
job_mark_t    job_quiet;
thr_t         thr       [NUM_CARRIERS];

nd_noise u_noise (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_cfg      (cfg),
    .i_glb      (glb),
    .i_restart  (restart),
    .i_job_evt  (job_evt),
    .i_stat     (stat),
    .i_job_end  (job_end),
    .i_job_abort(job_abort),
    .o_thr      (thr),
    .o_job_quiet(job_quiet)
);

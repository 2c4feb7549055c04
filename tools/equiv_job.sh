# Libraries and job file of the equivalence checks, used by equiv_units.py

equiv_lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
equiv_libs=(
  "$equiv_lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$equiv_lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$equiv_lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$equiv_lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$equiv_lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  "$equiv_lib_dir/fakeram7_256x256.lib"
  "$equiv_lib_dir/fakeram7_2048x39.lib"
  "$equiv_lib_dir/fakeram7_64x256.lib"
  "$equiv_lib_dir/fakeregfile_128x64.lib"
  "$equiv_lib_dir/fakeregfile_64x64.lib"
)
equiv_lib_args=()
for equiv_lib in "${equiv_libs[@]}"; do
  equiv_lib_args+=(--lib "$equiv_lib")
done

# Print dont_care when the reference's findings show values the source leaves open, else free
equiv_golden_x() {
  if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$1"; then
    echo dont_care
  else
    echo free
  fi
}

# Write DIR/job.yaml for the reference and netlist in DIR/in
# usage: equiv_write_job DIR TOP GOLDEN_X THREADS BUDGET_S BUDGET_GB [CLOCK [NETLIST_TOP]]
# A CLOCK of - leaves a job without a clock, for logic without registers.
equiv_write_job() {
  local lib_list clock=${7:-aclk}
  lib_list=$(printf "'%s', " "${equiv_libs[@]}")
  cat >"$1/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$2'
verilog_design2_top: '${8:-$2}'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $3
coarse_cells: true
$([ "$clock" = - ] || echo "clock: ['$clock']")
hints: ['in/stages']
threads: $4
budget_wall_s: $5
budget_rss_gb: $6
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB
}

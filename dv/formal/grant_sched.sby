[tasks]
order
keys
wait
time

[options]
mode prove
depth 3
keys: depth 2
wait: depth 2
timeout 300

[engines]
smtbmc bitwuzla

[script]
# build index 4 of hbl_pkg::build_cfg(), the parameter-range minimum
read_slang -D SYNTHESIS -D FORMAL -G BUILD=4 --top fv_grant_sched hbl_pkg.sv hbl_ram_1r1w.sv hbl_us_counters.sv hbl_us_frame_table.sv hbl_us_responses.sv hbl_us_grant_sched.sv fv_grant_sched.sv
prep -top fv_grant_sched
# The time arithmetic slows a joint proof down too far, so it is proved in
# steps, each task assuming what the tasks before it proved (see the README).
select -set keys c:h_keys c:h_fresh c:*h_base
select -set wait c:h_wait_times
select -set timing c:p_issue_not_early c:p_issue_on_time c:p_deadline c:u_sched.ap_issue_time c:u_sched.ap_issue_deadline c:h_late_due c:h_burst_time c:h_burst_due c:h_past_deadline
order: chformal -assert -remove @keys @wait @timing
keys: chformal -assert -remove @wait @timing
keys: chformal -assert -assert2assume c:* @keys %d
wait: chformal -assert -remove @timing
wait: chformal -assert -assert2assume c:* @wait %d
time: chformal -assert -assert2assume c:* @timing %d

# paths from the repository root, where make runs
[files]
rtl/hbl_pkg.sv
rtl/hbl_ram_1r1w.sv
rtl/hbl_us_counters.sv
rtl/hbl_us_frame_table.sv
rtl/hbl_us_responses.sv
rtl/hbl_us_grant_sched.sv
dv/formal/fv_grant_sched.sv

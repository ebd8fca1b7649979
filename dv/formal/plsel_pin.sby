[tasks]
prove
pins
waits
reach

# Task prove is unbounded (abc pdr). Tasks pins and waits are bounded: no
# failure within 14 steps from reset, and nothing is proved beyond that.
[options]
timeout 1800
prove: mode prove
pins: mode bmc
pins: depth 14
waits: mode bmc
waits: depth 14
reach: mode cover
reach: depth 20

[engines]
prove: abc pdr
pins: smtbmc bitwuzla
waits: smtbmc bitwuzla
reach: smtbmc boolector

[script]
read_slang -D FORMAL --top plsel_pin_harness @FILES@
prep -top plsel_pin_harness
# The unbounded task cuts the egress credit module out, so that its outputs are free, which covers
# every answer that the module can give
prove: cutpoint -noscopeinfo w:dut.u_ecr.o_*
flatten
memory_map
opt_clean
check
# Read multiplexers of the tables have inputs for words past the last entry, which no address reaches
setundef -undriven -zero
prove: chformal -assert -remove */*a_pinned */*a_release_first */*a_release_snapshot */*a_plain_follows */*a_idle_grant */*a_idle_plane
pins: chformal -assert -remove */*a_latency */*a_desc */*a_plane_range */*a_ack_req */*a_release_first */*a_release_snapshot */*a_plain_follows
waits: chformal -assert -remove */*a_idle_grant */*a_idle_plane */*a_latency */*a_desc */*a_plane_range */*a_ack_req */*a_flow_tag */*a_flow_idx */*a_pinned */*a_one_bind
reach: chformal -assert -remove
select -count t:$check

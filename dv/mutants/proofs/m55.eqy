# builds: small large lane1 wide elen32 narrow

# The run select loops of the large builds pass slang's default unroll limit of 4000.
[gold]
read_slang --unroll-limit 1000000 -I {gold} {gold}/dvr_map.v {gold}/dvr_spec.v --top dvr_spec {overrides}
prep -top dvr_spec

[gate]
read_slang --unroll-limit 1000000 -I {gate} {gate}/dvr_map.v {gate}/dvr_spec.v --top dvr_spec {overrides}
prep -top dvr_spec

# One partition in bitwuzla, since the default split gives 12,000 partitions at large and
# yosys's sat needs over seven minutes for the indexed writes of touched_next.
[collect *]
group *

[strategy bitwuzla]
use sby
engine smtbmc bitwuzla
depth 1

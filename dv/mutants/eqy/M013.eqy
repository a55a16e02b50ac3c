# ============================================================================
# M013.eqy
# Ring-end clamp of the fetch burst length
# ============================================================================

# Runs in build/mutants/M013, which holds the mutated tree and an unchanged
# copy in gold/. One merged partition keeps the proof to a single solver run.

[gold]
read_slang gold/rtl/common/scn_pkg.sv gold/rtl/common/scn_rr_arb.sv gold/rtl/cmd_proc/scn_cmd_pkg.sv gold/rtl/cmd_proc/scn_cmd_fetch.sv --top scn_cmd_fetch
prep -top scn_cmd_fetch
memory_map

[gate]
read_slang rtl/common/scn_pkg.sv rtl/common/scn_rr_arb.sv rtl/cmd_proc/scn_cmd_pkg.sv rtl/cmd_proc/scn_cmd_fetch.sv --top scn_cmd_fetch
prep -top scn_cmd_fetch
memory_map

[partition *]
merge *

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla

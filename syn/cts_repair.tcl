# =============================================================================
# cts_repair.tcl : timing repair after CTS with a wider buffer budget
# =============================================================================

# The flow's own repair stops at 20% new buffers. A unit that captures wide
# port buses straight into flops needs more hold buffers than that, because
# those flops sit about 400 ps deep in the clock tree while the minimum input
# delay is 150 ps. The budget is 80%.
repair_timing_helper -max_buffer_percent 80

detailed_placement
check_placement -verbose

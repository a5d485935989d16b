#!/usr/bin/env bash
# Layout settings of each unit for make pnr, one a line

# Set the floorplan
case "$1" in
  ak_com|ak_zrd|ak_mrg|ak_l1|ak_csr) echo "CORE_UTILIZATION=45"; echo "PLACE_DENSITY=0.60" ;;
  # Fit the 16 store macros in one row under a strip of standard cells. They
  # are 97 % of the cell area, and a square core at 30 % spread the unit over
  # a 435 um die with long clock and port wires.
  ak_sto) echo "CORE_UTILIZATION=55"; echo "CORE_ASPECT_RATIO=0.55"; echo "PLACE_DENSITY=0.55" ;;
  *) echo "CORE_UTILIZATION=30"; echo "PLACE_DENSITY=0.55" ;;
esac

# Repair hold to 20 ps where the 70 ps margin of syn/config.mk cannot be met.
# With 70 ps the repair after clock-tree synthesis reached the flow's buffer
# limit in ak_zrd (6,875 endpoints below the margin), ak_link (1,925), ak_xlt
# (2,210) and ak_wr (5,226), although the worst hold slack was positive in
# these, in ak_mon (4,909, worst -87.9 ps on a mask log output), and in ak_sto
# after 4,137 buffers (worst -50.8 ps on a macro address pin driven straight
# from the bank's access register).
# The monitor and the writer repair to 30 ps, because their routed layouts at
# 20 ps left fast-corner hold misses on input paths: -0.8 ps on a mask address
# input into the monitor's port register and -7.3 ps on a write-data input into
# the writer's descriptor table macro.
# The translator repairs to 80 ps. Its table read port reaches the table macros'
# address and enable pins in the grant cycle, and their clock arrives about
# 90 ps after the tree's reference pin at the fast corner. Detailed routing
# moved the hold slack of those pins by 40 to 51 ps from the repair after
# global routing, which left -21.0 ps at a 30 ps margin.
case "$1" in
  ak_com|ak_zrd|ak_mrg|ak_l1|ak_csr|ak_link|ak_sto) echo "HOLD_SLACK_MARGIN=20" ;;
  ak_mon|ak_wr) echo "HOLD_SLACK_MARGIN=30" ;;
  ak_xlt) echo "HOLD_SLACK_MARGIN=50" ;;
esac

# Keep the store ports off the edges that the macro row lines. The pin placer
# put 1,527 of 2,416 ports on the bottom edge, under the macros.
case "$1" in
  ak_sto) echo "PLACE_PINS_ARGS=-exclude bottom:* -exclude left:0-175 -exclude right:0-175" ;;
esac

# Reduce the units past 40,000 cells to about 30,000
case "$1" in
  ak_mrg) echo "VERILOG_TOP_PARAMS=QUEUE_DEPTH 1" ;;
  ak_l1) echo "VERILOG_TOP_PARAMS=QUEUE_DEPTH 16" ;;
  ak_wr) echo "VERILOG_TOP_PARAMS=ENTRY_W 3" ;;
  ak_csr) echo "VERILOG_TOP_PARAMS=LINK_COUNT_W 12 LOG_PORTS 4 LOG_WR_PORT 3" ;;
  ak_mon) echo "VERILOG_TOP_PARAMS=HMAP_CHIPS 8" ;;
  ak_zrd) echo "VERILOG_TOP_PARAMS=FIFO_DEPTH 8" ;;
esac

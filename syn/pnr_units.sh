#!/usr/bin/env bash
# Floorplan settings of each unit for make pnr
# AK_CLOCK_LATENCY is the unit's clock insertion delay at the slow corner in
# ps: 135 for ak_com and 450 for ak_xlt are read from their clock trees, and
# the other figures are first estimates from the size and macros of each unit.
case "$1" in
  ak_com) echo "CORE_UTILIZATION=45 PLACE_DENSITY=0.60 AK_CLOCK_LATENCY=135" ;;
  ak_zrd|ak_mrg|ak_l1|ak_csr) echo "CORE_UTILIZATION=45 PLACE_DENSITY=0.60 AK_CLOCK_LATENCY=300" ;;
  ak_xlt|ak_sto) echo "CORE_UTILIZATION=30 PLACE_DENSITY=0.55 AK_CLOCK_LATENCY=450" ;;
  *) echo "CORE_UTILIZATION=30 PLACE_DENSITY=0.55 AK_CLOCK_LATENCY=300" ;;
esac

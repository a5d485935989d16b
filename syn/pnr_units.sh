#!/usr/bin/env bash
# Floorplan settings of each unit for make pnr
case "$1" in
  ak_zrd|ak_com|ak_mrg|ak_l1|ak_csr) echo "CORE_UTILIZATION=45 PLACE_DENSITY=0.60" ;;
  *) echo "CORE_UTILIZATION=30 PLACE_DENSITY=0.55" ;;
esac

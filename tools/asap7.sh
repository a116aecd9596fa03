#!/usr/bin/env bash
# ASAP7 files for synthesis, sourced by the other scripts

if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms/asap7" ]; then
  echo "asap7: FLOW_HOME does not name the OpenROAD flow scripts with the asap7 platform"
  return 1
fi
asap7="$FLOW_HOME/platforms/asap7"

# List the macros of syn/macros.mk
gw_macros=$(grep -oE '^\s+fake[a-z0-9_]+' syn/macros.mk | tr -d ' ')

slow_libs=()
for group in AO INVBUF OA SEQ SIMPLE; do
  slow_libs+=("$asap7"/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*)
done
macro_libs=()
macro_lefs=()
for macro in $gw_macros; do
  macro_libs+=("$asap7/lib/NLDM/$macro.lib")
  macro_lefs+=("$asap7/lef/$macro.lef")
done
for file in "${slow_libs[@]}" "${macro_libs[@]}" "${macro_lefs[@]}"; do
  if [ ! -f "$file" ]; then
    echo "asap7: $file is missing"
    return 1
  fi
done

export GW_LIBS="${slow_libs[*]} ${macro_libs[*]}"
export GW_LEFS="$asap7/lef/asap7_tech_1x_201209.lef $asap7/lef/asap7sc7p5t_28_R_1x_220121a.lef ${macro_lefs[*]}"
export GW_RC_TCL="$asap7/setRC.tcl"
export GW_DONT_USE="*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*"
export GW_TIEHI="TIEHIx1_ASAP7_75t_R H"
export GW_TIELO="TIELOx1_ASAP7_75t_R L"
export GW_CELL_MODELS="$asap7/verilog/stdcell"


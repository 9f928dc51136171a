# Sets libs (the ASAP7 slow-corner and macro Liberty files) and sources (the RTL) for the synthesis scripts.
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=()
for family in AO INVBUF OA SEQ SIMPLE; do
  libs+=("$(ls "$lib_dir"/asap7sc7p5t_${family}_RVT_SS_nldm_*.lib* | head -n 1)")
done
for macro in $(grep -v '^\s*#' dv/macros/macros.f); do
  libs+=("$lib_dir/$(basename "$macro" .v).lib")
done
sources=$(grep -v "^+" rtl/ez_cabac_top.f | tr "\n" " ")

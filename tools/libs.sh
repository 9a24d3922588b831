# ASAP7 RVT libraries of the SS corner: standard cells first, since the first library sets the
# time unit, then the macros
if [[ -z "${FLOW_HOME:-}" ]]; then
  echo "FLOW_HOME is not set, so the ASAP7 libraries cannot be found" >&2
  exit 1
fi
asap7_lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
asap7_cell_libs=()
for name in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  asap7_cell_libs+=("$asap7_lib_dir/asap7sc7p5t_$name")
done
asap7_macro_libs=("$asap7_lib_dir"/fakeram*.lib "$asap7_lib_dir"/fakeregfile*.lib)
asap7_libs=("${asap7_cell_libs[@]}" "${asap7_macro_libs[@]}")
for lib in "${asap7_libs[@]}"; do
  [[ -f $lib ]] || { echo "library $lib is missing" >&2; exit 1; }
done

#!/usr/bin/env bash
# Equivalence of a synthesized or routed netlist against its RTL
#   run_equiv.sh TOP NETLIST STAGES_DIR WORK_DIR FILELIST "LIBERTY FILES"
# TBS_PARAMETERS may hold NAME=VALUE pairs for the top.
set -euo pipefail

top="$1"
netlist="$2"
stages="$3"
work="$4"
filelist="$5"
read -r -a libraries <<< "$6"
tools_dir="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"

# The checker refuses inputs in its working folder and paths through links
rm -rf "$work"
mkdir -p "$work/in"
work="$(cd "$work" && pwd -P)"

parameters=()
for assignment in ${TBS_PARAMETERS:-}; do
  parameters+=("-G" "$assignment")
done

# Libraries, unpacked where needed
job_libraries=()
for library in "${libraries[@]}"; do
  name="$(basename "$library" .gz)"
  if [[ "$library" == *.gz ]]; then
    gzip -dc "$library" > "$work/in/$name"
  else
    cp "$library" "$work/in/$name"
  fi
  job_libraries+=("'in/$name'")
done

# Reference from the RTL
reference_libraries=()
for library in "${libraries[@]}"; do
  reference_libraries+=("--lib" "$library")
done
gatesyn ref --top "$top" "${reference_libraries[@]}" "${parameters[@]}" \
  -o "$work/in/ref.v" --findings "$work/findings.txt" -F "$filelist" > "$work/ref.log" 2>&1 \
  || { cat "$work/ref.log"; echo "equivalence: the reference of $top could not be written"; exit 1; }

cp "$netlist" "$work/in/net.v"
if [[ -d "$stages" ]]; then
  cp -r "$stages" "$work/in/stages"
else
  mkdir -p "$work/in/stages"
fi

# Physical-only cells of the layout carry no logic
ignored="'TAPCELL_ASAP7_75t_R', 'FILLERxp5_ASAP7_75t_R', 'FILLER_ASAP7_75t_R', 'DECAPx1_ASAP7_75t_R', \
'DECAPx2_ASAP7_75t_R', 'DECAPx4_ASAP7_75t_R', 'DECAPx6_ASAP7_75t_R', 'DECAPx10_ASAP7_75t_R'"
library_list="$(IFS=,; echo "${job_libraries[*]}")"
sed -e "s|@TOP@|$top|g" -e "s|@LIBS@|$library_list|" -e "s|@IGNORED@|$ignored|" \
  "$tools_dir/equiv/job.yaml.in" > "$work/job.yaml"

cd "$work"
if eqcheck --config job.yaml > run.log 2>&1; then
  echo "equivalence: $top netlist equals its RTL"
else
  status=$?
  tail -20 run.log
  echo "equivalence: $top not proven (exit $status), see $work/run.log"
  exit 1
fi

#!/usr/bin/env bash
# Top-level cases with coverage

set -u

usage() {
  cat <<'EOF'
usage: dv/coverage/run_top.sh data_folder [case folder or folder of cases ...]

Builds the top-level testbench with the coverage flags in COV_FLAGS, then runs the cases
through dv/tb/run_cases.sh --no-build. Each case leaves top-<case>.dat in data_folder.
TB_BUILD, TB_JOBS, TB_SEED, TB_DESIGN and TB_RESULTS are passed on to run_cases.sh.
EOF
}

cd "$(dirname "$0")/../.." || exit 2

[ $# -ge 1 ] || { usage; exit 2; }
case "$1" in -h | --help) usage; exit 0 ;; esac
data_dir=$(realpath -m "$1")
shift

build_dir=${TB_BUILD:-build/tb}
jobs=${TB_JOBS:-$(nproc)}
design=${TB_DESIGN:--f rtl/dof_top.f -f rtl/dof_chk.f}
flags=${COV_FLAGS:---coverage-line --coverage-user}
export TB_BUILD=$build_dir TB_JOBS=$jobs

sim=$build_dir/obj/dof_tb_sim
mkdir -p "$build_dir/obj" "$build_dir/logs" "$data_dir"
rm -f "$data_dir"/top-*.dat "$build_dir"/logs/*.verdict

# Build the simulator with the same options as run_cases.sh plus the coverage flags
echo "coverage top: building $sim.bin"
# shellcheck disable=SC2086
if ! verilator --binary --timing --assert --x-initial unique --x-assign unique \
    --timescale 1ns/1ps -Wno-fatal -j "$jobs" -CFLAGS -O2 $flags \
    --top-module dof_tb -Mdir "$build_dir/obj" -o dof_tb_sim.bin \
    $design -f dv/tb/dof_tb.f rtl/lint_waivers.vlt > "$build_dir/build.log" 2>&1; then
  tail -n 40 "$build_dir/build.log"
  echo "coverage top: build failed, see $build_dir/build.log"
  exit 1
fi

# Name each case's coverage file after its folder
# run_cases.sh takes no extra simulator arguments, so a small launcher stands in for the binary
# and adds the coverage file name, because parallel cases would otherwise share coverage.dat.
cat > "$sim" <<EOF
#!/usr/bin/env bash
name=run
for arg in "\$@"; do
  case "\$arg" in +case=*) name=\$(basename "\${arg#+case=}") ;; esac
done
exec "$(realpath "$sim").bin" "\$@" +verilator+coverage+file+"$data_dir/top-\$name.dat"
EOF
chmod +x "$sim"

# Run the cases
dv/tb/run_cases.sh --no-build "$@"
status=$?

# Check that every case run left its data
missing=0
for verdict in "$build_dir"/logs/*.verdict; do
  [ -f "$verdict" ] || continue
  name=$(basename "$verdict" .verdict)
  if [ ! -s "$data_dir/top-$name.dat" ]; then
    echo "coverage top: $name left no coverage data"
    missing=$((missing + 1))
  fi
done
echo "coverage top: $(find "$data_dir" -name 'top-*.dat' | wc -l) data files, $missing missing"
[ $missing -eq 0 ] || exit 1
[ $status -eq 0 ] || exit 3
exit 0

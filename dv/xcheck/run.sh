#!/usr/bin/env bash
# Cross-check of the Sv39 and Sv48 table image on QEMU

set -u
cd "$(dirname "$0")/../.."
out=${BUILD:-build}/xcheck
timeout_s=${XCHECK_TIMEOUT:-120}
cross=riscv64-unknown-elf-gcc
qemu=qemu-system-riscv64
begin=$SECONDS
mkdir -p "$out"

fail() {
  echo "xcheck: FAIL, $*"
  exit 1
}

# Build the generator with the reference model and write the image
build_image() {
  command -v gcc >/dev/null || fail "gcc not found"
  echo "xcheck: building the table generator"
  gcc -O2 -Wall -Wextra -Idv/model -Idv/xcheck -o "$out/gen_tables" dv/xcheck/gen_tables.c dv/model/alb_model.c ||
    fail "generator build failed"
  rm -f "$out/image.elf" "$out/image.txt"
  "$out/gen_tables" "$out" || fail "generator failed"
}

if [ "${1:-}" = image ]; then
  build_image
  exit 0
fi

# Check the tools before any work
command -v "$cross" >/dev/null || fail "$cross not found"
command -v "$qemu" >/dev/null || fail "$qemu not found"
command -v timeout >/dev/null || fail "timeout not found"
[ -f "$($cross -print-file-name=picolibc.specs)" ] || fail "picolibc for $cross not found"

build_image

# Build the bare-metal program
echo "xcheck: building the RISC-V program"
$cross --specs=picolibc.specs -march=rv64imac_zicsr_zifencei -mabi=lp64 -mcmodel=medany -O2 -Wall -Wextra \
  -nostartfiles -T dv/xcheck/xcheck.ld -Wl,--no-warn-rwx-segments -Idv/xcheck -o "$out/xcheck.elf" \
  dv/xcheck/start.S dv/xcheck/xcheck.c || fail "program build failed"

# Run each mode on QEMU with Svnapot on
failed=0
summary=()
for mode in sv39:8 sv48:9; do
  name=${mode%%:*}
  satp=${mode##*:}
  log=$out/qemu_$name.log
  echo "xcheck: running $name on QEMU (time-out ${timeout_s} s)"
  timeout "$timeout_s" "$qemu" -machine virt -cpu rv64,svnapot=true -m 2G -smp 1 -nographic -monitor none \
    -serial stdio -bios none -kernel "$out/xcheck.elf" \
    -device loader,file="$out/image.elf" \
    -device loader,addr=0x80100000,data="$satp",data-len=4 </dev/null >"$log" 2>&1
  status=$?
  sed 's/^/  /' "$log"
  result=$(grep -E "^xcheck: $name (PASS|FAIL)," "$log" | tail -1)
  if [ "$status" -eq 124 ]; then
    summary+=("$name FAIL (time-out after ${timeout_s} s)")
    failed=1
  elif [ "$status" -ne 0 ] || [ -z "$result" ] || ! echo "$result" | grep -q " PASS,"; then
    summary+=("$name FAIL (exit status $status)")
    failed=1
  else
    summary+=("$name PASS, ${result#*PASS, }")
  fi
done

echo
for line in "${summary[@]}"; do
  echo "xcheck: $line"
done
echo "xcheck: took $((SECONDS - begin)) s"
[ "$failed" -eq 0 ] || fail "see $out/qemu_*.log"
echo "xcheck: PASS"

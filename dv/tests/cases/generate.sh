#!/usr/bin/env bash
# Builds the test programs, runs them on Spike and converts the commit logs.
# usage: dv/tests/cases/generate.sh [BUILD_DIR [PROGRAM...]], from anywhere; SPIKE names the
# simulator
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
build=${1:-$here/../../../build/cases}
shift || true
spike=${SPIKE:-spike}
mkdir -p "$build"

cflags=(-march=rv64imafd_zicsr_zifencei -mabi=lp64d -mcmodel=medany -O2
  -ffreestanding -fno-builtin -nostdlib -nostartfiles -I "$here/src" -Wl,--no-warn-rwx-segments)

programs=("$@")
[ ${#programs[@]} -gt 0 ] || programs=(copysum sort list lock mmio reduced buserror split splitdev)

for prog in "${programs[@]}"; do
  src=$here/src/$prog.c
  [ -f "$src" ] || src=$here/src/$prog.S

  # The reduced builds' program brings its own start, because boot.S writes every entry. The
  # checker's split-mode programs bring theirs too and live above the main programs in RAM.
  boot=("$here/src/boot.S")
  link=("-T" "$here/src/link.ld")
  mode=()
  case "$prog" in
    reduced)
      boot=()
      mode=(--reduced)
      ;;
    split | splitdev)
      boot=()
      link=("-T" "$here/src/split.ld")
      src=$here/src/split.S
      [ "$prog" = split ] || link+=(-DSPLIT_DEVICE)
      ;;
  esac
  elf=$build/$prog.elf
  riscv64-unknown-elf-gcc "${cflags[@]}" "${link[@]}" -o "$elf" "${boot[@]}" "$src"
  riscv64-unknown-elf-objdump -d "$elf" >"$build/$prog.dis"

  # RAM as linked, plus a page of device scratch registers; the CLINT is built in
  "$spike" -l --log="$build/$prog.spike" --log-commits --isa=rv64imafd_zicsr_zifencei \
    --priv=msu -m0x80000000:0x100000,0x20000000:0x1000 --instructions=2000000 "$elf"

  sym() { riscv64-unknown-elf-nm "$elf" | awk -v s="$1" '$3 == s { print $1 }'; }
  python3 "$here/convert.py" "$build/$prog.spike" "$elf" "$here/$prog" \
    --start "$(sym _start)" --halt "$(sym _halt)" "${mode[@]}"
done

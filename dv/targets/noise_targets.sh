#!/usr/bin/env bash
# measures the noise-statistics accuracy point and the asperity ber loss on wrc_top and the double model
# usage: noise_targets.sh ber|asperity   (environment: BUILD, OUT, SECTORS, SKIP, SNRS, SNR, AMPLITUDE)
set -u
part=$1
build=${BUILD:-build}/det
rtl=$build/top/obj/tb_targets
model=$build/double_main
out=${OUT:-$build/noise_targets}
mkdir -p "$out"
run="+verilator+rand+reset+2 +verilator+seed+7 +verbose=0"

for tool in "$rtl" "$model"; do
  if [ ! -x "$tool" ]; then
    echo "noise targets: FAIL, $tool is missing"
    exit 1
  fi
done

field() {
  grep -m1 "$2" "$1" | sed "s/.*$2 *\([-+0-9.e]*\).*/\1/"
}

# snr at ber 1e-3 from a table of "snr ber" lines, by linear interpolation of log10(ber)
crossing() {
  awk -v col="$2" '
    { snr[NR] = $1; b[NR] = $col }
    END {
      t = log(1e-3) / log(10)
      for (i = 1; i < NR; i++) {
        if (b[i] > 0 && b[i+1] > 0) { x = log(b[i]) / log(10); y = log(b[i+1]) / log(10)
          if ((x - t) * (y - t) <= 0) { printf "%.3f\n", snr[i] + (t - x) * (snr[i+1] - snr[i]) / (y - x); exit 0 } }
      }
      print "none"
    }' "$1"
}

case $part in
ber)
  sectors=${SECTORS:-55}
  skip=${SKIP:-12}
  total=$((sectors + skip))
  snrs=${SNRS:-16.5 17 17.5 18 18.5}
  table=$out/ns_ber.txt
  : > "$table"
  # every point and both sides run at once, then the table is put together
  for snr in $snrs; do
    for wb in 1 0; do
      "$rtl" +seed=11 +sectors="$total" +length=36864 +snr="$snr" +latency=700 +ns_wb=$wb +skip="$skip" \
        $run > "$out/ns_rtl_${wb}_$snr.log" 2>&1 &
    done
    for adapt in 1 0; do
      "$model" -snr "$snr" -sectors "$total" -length 36864 -seed 11 -ns-adapt $adapt -skip "$skip" \
        > "$out/ns_double_${adapt}_$snr.log" 2>&1 &
    done
  done
  wait
  for snr in $snrs; do
    row="$snr"
    for wb in 1 0; do
      log=$out/ns_rtl_${wb}_$snr.log
      grep -q '^det top: PASS' "$log" || { echo "noise targets: FAIL, rtl run at $snr dB (write-back $wb) did not pass"; tail -5 "$log"; exit 1; }
      row="$row $(field "$log" "raw ber")"
    done
    for adapt in 1 0; do
      dlog=$out/ns_double_${adapt}_$snr.log
      b=$(sed -n 's/.* ber \([-+0-9.e]*\) .*/\1/p' "$dlog")
      [ -n "$b" ] || { echo "noise targets: FAIL, double model at $snr dB did not finish"; exit 1; }
      row="$row $b"
    done
    echo "$row" | tee -a "$table"
  done
  rs=$(crossing "$table" 2); rr=$(crossing "$table" 3); ds=$(crossing "$table" 4); dr=$(crossing "$table" 5)
  echo "noise targets: $sectors sectors of 36,864 bits a point after $skip sectors of adaptation"
  echo "noise targets: ber 1e-3 at $rs dB with noise statistics, $rr dB without (rtl)"
  echo "noise targets: ber 1e-3 at $ds dB with double-precision noise statistics, $dr dB without (double model)"
  if [ "$rs" = none ] || [ "$ds" = none ]; then
    echo "noise targets: FAIL, ber 1e-3 is not bracketed by the sweep"
    exit 1
  fi
  gap=$(awk -v a="$rs" -v b="$ds" 'BEGIN { printf "%.3f", a - b }')
  echo "noise targets: gap $gap dB (target 0.25)"
  if awk -v g="$gap" 'BEGIN { exit !(g <= 0.25) }'; then
    echo "noise targets: ber PASS"
  else
    echo "noise targets: ber FAIL"
    exit 1
  fi
  ;;
asperity)
  sectors=${SECTORS:-55}
  snr=${SNR:-18.5}
  amplitude=${AMPLITUDE:-2.5}
  table=$out/ta_ber.txt
  : > "$table"
  for mode in none off on; do
    log=$out/ta_$mode.log
    extra="+asperity=$amplitude"
    [ $mode = none ] && extra=""
    [ $mode = on ] && extra="$extra +ta=1"
    "$rtl" +seed=13 +sectors="$sectors" +length=36864 +snr="$snr" +latency=0 +expect_all=0 +skip=1 $extra \
      $run > "$log" 2>&1
    grep -q '^det top: PASS' "$log" || { echo "noise targets: FAIL, rtl run $mode did not pass"; tail -5 "$log"; exit 1; }
    echo "$mode $(field "$log" "raw ber") $(field "$log" "mutual information")" | tee -a "$table"
  done
  awk -v snr="$snr" -v a="$amplitude" '
    { ber[$1] = $2; mi[$1] = $3 }
    END {
      printf "noise targets: %s dB, one asperity of %s a sector: raw ber %.3e without asperities, %.3e with them and detection off, %.3e with detection on\n", snr, a, ber["none"], ber["off"], ber["on"]
      printf "noise targets: mutual information %.4f, %.4f and %.4f bit/bit\n", mi["none"], mi["off"], mi["on"]
    }' "$table"
  ;;
*)
  echo "noise targets: FAIL, unknown part $part"
  exit 1
  ;;
esac

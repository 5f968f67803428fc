#!/usr/bin/env bash
# measures the stated targets on wrc_top and on the double-precision model
# usage: targets.sh ber|acquisition|slip|noise-free|r4-wb
# environment: BUILD, OUT, SECTORS, SNRS, SNR, PHASES, ADAPT (static, lms or detuned),
# DELAY_BOUND and PHASE_BOUND for r4-wb, SEEDS, TOOLS and ACQ_JOBS for acquisition
set -u
part=$1
build=${BUILD:-build}/det
rtl=$build/top/obj/tb_targets
model=$build/double_main
out=${OUT:-$build/targets}
mkdir -p "$out"
run="+verilator+rand+reset+2 +verilator+seed+7 +verbose=0"

for tool in "$rtl" "$model"; do
  if [ ! -x "$tool" ]; then
    echo "targets: FAIL, $tool is missing"
    exit 1
  fi
done

field() {
  # prints the first number after the text $2 on the line that holds it
  grep -m1 "$2" "$1" | sed "s/.*$2 *\([-+0-9.e]*\).*/\1/"
}

# equalizer adaptation of a run: static taps, the lms from the zone's taps, or from detuned taps,
# each sector from the programmed taps (the equalizer chapter leaves its write-back off)
case ${ADAPT:-static} in
static) adapt=""; dadapt="" ;;
lms) adapt="+adapt=3 +expect_all=0"; dadapt="-adapt 3" ;;
detuned) adapt="+adapt=3 +detune=0.3 +expect_all=0"; dadapt="-adapt 3 -detune 0.3" ;;
*) echo "targets: FAIL, unknown ADAPT ${ADAPT}"; exit 1 ;;
esac

case $part in
ber)
  sectors=${SECTORS:-55}
  snrs=${SNRS:-17 18 18.5 19 20}
  table=$out/ber.txt
  : > "$table"
  for snr in $snrs; do
    log=$out/ber_rtl_$snr.log
    "$rtl" +seed=11 +sectors="$sectors" +length=36864 +snr="$snr" +latency=700 $adapt $run > "$log" 2>&1
    grep -q '^det top: PASS' "$log" || { echo "targets: FAIL, rtl run at $snr dB did not pass"; tail -5 "$log"; exit 1; }
    dlog=$out/ber_double_$snr.log
    "$model" -snr "$snr" -sectors "$sectors" -length 36864 -seed 11 $dadapt > "$dlog" 2>&1 ||
      { echo "targets: FAIL, double model at $snr dB did not finish"; exit 1; }
    missed=$(grep -m1 "without sync" "$log" | sed 's/.* \([0-9]*\) without sync.*/\1/')
    [ "$missed" = 0 ] || echo "targets: $missed of $sectors sectors at $snr dB without sync, left out of the ber"
    rb=$(field "$log" "raw ber"); rm=$(field "$log" "mutual information")
    rl=$(field "$log" "latency max")
    db=$(sed -n 's/.* ber \([-+0-9.e]*\) .*/\1/p' "$dlog"); dm=$(sed -n 's/.* mi \([-+0-9.e]*\),.*/\1/p' "$dlog")
    echo "$snr $rb $rm $db $dm $rl" | tee -a "$table"
  done
  # snr at ber 1e-3 by linear interpolation of log10(ber), mi of both at the model's point
  awk -v bits=$((sectors * 36864)) '
    function at(x0, y0, x1, y1, y) { return x0 + (y - y0) * (x1 - x0) / (y1 - y0) }
    { snr[NR] = $1; rb[NR] = $2; rm[NR] = $3; db[NR] = $4; dm[NR] = $5; if ($6 > lat) lat = $6 }
    END {
      t = log(1e-3) / log(10)
      for (i = 1; i < NR; i++) {
        if (rb[i] > 0 && rb[i+1] > 0) { a = log(rb[i])/log(10); b = log(rb[i+1])/log(10)
          if ((a - t) * (b - t) <= 0 && !rs) rs = at(snr[i], a, snr[i+1], b, t) }
        if (db[i] > 0 && db[i+1] > 0) { a = log(db[i])/log(10); b = log(db[i+1])/log(10)
          if ((a - t) * (b - t) <= 0 && !ds) { ds = at(snr[i], a, snr[i+1], b, t); k = i } }
      }
      if (!rs || !ds) { print "targets: FAIL, ber 1e-3 is not bracketed by the sweep"; exit 1 }
      f = (ds - snr[k]) / (snr[k+1] - snr[k])
      rmi = rm[k] + f * (rm[k+1] - rm[k]); dmi = dm[k] + f * (dm[k+1] - dm[k])
      printf "targets: %d bits a point, rtl ber 1e-3 at %.3f dB, double model at %.3f dB, gap %.3f dB (target 0.25)\n", bits, rs, ds, rs - ds
      printf "targets: llr mutual information at %.3f dB, rtl %.4f, double model %.4f, gap %.4f (target 0.01)\n", ds, rmi, dmi, dmi - rmi
      printf "targets: adc-to-llr latency max %d cycles (target 700)\n", lat
      bad = (rs - ds > 0.25) + (dmi - rmi > 0.01) + (lat > 700)
      print bad ? "targets: ber FAIL" : "targets: ber PASS"
      exit bad ? 1 : 0
    }' "$table"
  ;;
acquisition)
  # one condition is an offset, a sampling phase at preamble bit 0 and a kind of read (a first read,
  # or a learned frequency); its rms is taken over preamble bits 80 to 95 of at least SEEDS sectors,
  # each with its own noise, every sector of a run starting at the condition's phase. A learned-frequency
  # run has two more sectors, because with 512-bit codewords the second sector can start before the
  # first one's write-back lands, and every sector counts only in its own kind.
  snrs=${SNRS:-${SNR:-18.2 24}}
  phases=${PHASES:-16}
  seeds=${SEEDS:-20}
  tools=${TOOLS:-rtl double}
  list=$out/acquisition_jobs.txt
  : > "$list"
  for snr in $snrs; do
    for tool in $tools; do
      for offset in -0.003 0 0.003; do
        for ((p = 0; p < phases; p++)); do
          for kind in first learned; do echo "$tool $snr $offset $p $kind" >> "$list"; done
        done
      done
    done
  done
  began=$(date +%s)
  OUT=$out PHASES=$phases SEEDS=$seeds xargs -P "${ACQ_JOBS:-2}" -L 1 bash "$0" acquisition-one < "$list"
  took=$(($(date +%s) - began))
  table=$out/acquisition.txt
  : > "$table"
  status=0
  while read -r tool snr offset p kind; do
    log=$out/acq_${tool}_${snr}_${offset}_${p}_$kind.log
    if [ ! -f "$log.ok" ]; then
      echo "targets: FAIL, $tool run at $snr dB, offset $offset, phase $p/$phases, $kind did not pass"
      status=1
      continue
    fi
    # rms of the sectors of the run's own kind
    grep "sector [0-9]* acquisition $kind, " "$log" |
      sed 's/.* rms \([0-9.]*\) T over \([0-9]*\) instants, phase \([0-9.]*\).*/\1 \2 \3/' |
      awk -v head="$tool $snr $offset $p $kind" '
        { sq += $1 * $1 * $2; n += $2; k++; if ($1 > w) w = $1; ph = $3 }
        END { printf "%s %d %d %.5f %.4f %.4f\n", head, k, n, n ? sqrt(sq / n) : -1, w, ph }' >> "$table"
  done < "$list"
  awk -v seeds="$seeds" -v phases="$phases" -v took="$took" -v jobs="${ACQ_JOBS:-2}" -v failed=$status '
    function label(o, p, k) { return sprintf("%s, offset %+.1f %%, phase %d/%d", k == "first" ? "first read" : "learned frequency", o * 100, p, phases) }
    {
      key = $1 " " $2; keys[key] = 1; conditions[key]++
      if ($6 < seeds) { short[key]++ }
      if ($8 >= 0.04) over[key]++
      if ($8 > worst[key]) { worst[key] = $8; worst_at[key] = label($3, $4, $5) }
      if ($9 > single[key]) { single[key] = $9; single_at[key] = label($3, $4, $5) }
      sq[key, $5] += $8 * $8 * $7; n[key, $5] += $7
    }
    END {
      bad = failed
      for (key in keys) {
        split(key, part, " ")
        who = part[1] == "rtl" ? "rtl" : "double model"
        printf "targets: %s at %s dB, %d conditions of at least %d sectors, worst condition %.4f T (%s), %d at or above 0.04 T\n", \
          who, part[2], conditions[key], seeds, worst[key], worst_at[key], over[key] + 0
        printf "targets: %s at %s dB, all first reads %.4f T, all learned %.4f T, worst single sector %.4f T (%s)\n", \
          who, part[2], sqrt(sq[key, "first"] / n[key, "first"]), sqrt(sq[key, "learned"] / n[key, "learned"]), single[key], single_at[key]
        if (short[key]) printf "targets: %s at %s dB, %d conditions with fewer than %d sectors of their kind\n", who, part[2], short[key], seeds
        met = conditions[key] == 6 * phases && !short[key] && !over[key]
        printf "targets: %s at %s dB, acquisition %s\n", who, part[2], met ? "met" : "not met"
        if (part[1] == "rtl" && !met) bad = 1
        if (part[1] == "rtl") rtl++
      }
      printf "targets: %d runs in %d s with %d jobs\n", NR, took, jobs
      if (!rtl) bad = 1
      print bad ? "targets: acquisition FAIL" : "targets: acquisition PASS"
      exit bad ? 1 : 0
    }' "$table"
  ;;
acquisition-one)
  # one condition on one tool, started by the acquisition part
  tool=$2; snr=$3; offset=$4; p=$5; kind=$6
  seeds=${SEEDS:-20}
  phase=$(awk -v p="$p" -v n="${PHASES:-16}" 'BEGIN { printf "%.6f", p / n }')
  offset_index=$(awk -v o="$offset" 'BEGIN { print (o < 0) ? 0 : (o > 0) ? 2 : 1 }')
  seed=$((1000 + 100 * offset_index + 2 * p))
  count=$seeds
  wb=""; dwb=""
  if [ "$kind" = learned ]; then seed=$((seed + 1)); count=$((seeds + 2)); wb="+wb=2"; dwb="-wb 2"; fi
  log=$out/acq_${tool}_${snr}_${offset}_${p}_$kind.log
  rm -f "$log.ok"
  if [ "$tool" = rtl ]; then
    "$rtl" +seed=$seed +sectors=$count +length=512 +snr="$snr" +offset="$offset" +sector_phase="$phase" \
      +latency=0 +expect_all=0 +adapt=3 $wb $run > "$log" 2>&1
    grep -q '^det top: PASS' "$log" && touch "$log.ok"
  else
    "$model" -snr "$snr" -sectors $count -length 512 -offset "$offset" -sector-phase "$phase" -seed $seed \
      -adapt 3 $dwb > "$log" 2>&1 && touch "$log.ok"
  fi
  exit 0
  ;;
noise-free)
  # error at preamble bit 80 without noise, from every phase, first read and learned frequency
  phases=${PHASES:-16}
  limit=${LIMIT:?the bound of the timing chapter}
  worst=0
  for offset in -0.003 0 0.003; do
    for ((p = 0; p < phases; p++)); do
      phase=$(awk -v p=$p -v n=$phases 'BEGIN { printf "%.4f", p / n }')
      log=$out/clean_${offset}_$p.log
      "$rtl" +seed=$((41 + p)) +sectors=3 +length=512 +snr=0 +offset="$offset" +phase="$phase" \
        +latency=0 +wb=2 $run > "$log" 2>&1
      grep -q '^det top: PASS' "$log" || { echo "targets: FAIL, noise-free run at offset $offset phase $phase did not pass"; exit 1; }
      e=$(grep -m1 "at preamble bit 80" "$log" | sed 's/.*at most \([0-9.]*\) T over \([0-9]*\) sectors.*/\1 \2/')
      echo "$offset $phase $e"
      worst=$(echo "$worst ${e% *}" | awk '{ print ($2 > $1) ? $2 : $1 }')
    done
  done
  echo "targets: noise-free timing error at preamble bit 80 at most $worst T, bound $limit T"
  awk -v w="$worst" -v l="$limit" 'BEGIN { exit (w < l) ? 0 : 1 }' && echo "targets: noise-free PASS" || { echo "targets: noise-free FAIL"; exit 1; }
  ;;
slip)
  # both offsets at once
  snr=${SNR:-18.2}
  sectors=${SECTORS:-200}
  status=0
  for offset in 0.003 -0.003; do
    "$rtl" +seed=31 +sectors="$sectors" +length=36864 +snr="$snr" +offset="$offset" +latency=700 \
      +expect_all=0 ${ADAPT_SLIP:-+wb=2 +adapt=3} $run > "$out/slip_$offset.log" 2>&1 &
  done
  wait
  for offset in 0.003 -0.003; do
    log=$out/slip_$offset.log
    slips=$(grep -m1 "cycle slips" "$log" | sed 's/det top: \([0-9]*\) cycle slips.*/\1/')
    slipped=$(grep -m1 "cycle slips" "$log" | sed 's/.*, in \([0-9]*\) sectors.*/\1/')
    packets=$(grep -m1 "complete packets" "$log" | sed 's/.* \([0-9]*\) complete packets.*/\1/')
    nosync=$(grep -m1 "without sync" "$log" | sed 's/.* \([0-9]*\) without sync.*/\1/')
    ber=$(field "$log" "raw ber")
    echo "targets: offset $offset, $sectors sectors at $snr dB, $packets complete packets, $nosync without sync, raw ber $ber, $slips cycle slips in $slipped sectors"
    if ! grep -q '^det top: PASS' "$log" || [ "$slips" != 0 ]; then status=1; fi
  done
  [ $status = 0 ] && echo "targets: slip PASS" || echo "targets: slip FAIL"
  exit $status
  ;;
r4-wb)
  # one zone read again and again with the lms, timing and equalizer write-back on; with E2E=1 every
  # written-back set read over apb is also checked against the register model of the end-to-end run
  snr=${SNR:-18.2}
  sectors=${SECTORS:-200}
  # without a bound from the equalizer chapter the run still reports its figures, and fails
  delay=${DELAY_BOUND:-0}
  phase=${PHASE_BOUND:-0}
  # both offsets run at once
  for offset in 0.003 -0.003; do
    "$rtl" +seed=61 +sectors="$sectors" +length=36864 +snr="$snr" +offset="$offset" +latency=700 \
      +wb=6 +adapt=3 +max_slips=0 +expect_all=1 +e2e=${E2E:-0} +watch_taps=1 \
      +delay_bound="$delay" +phase_bound="$phase" $run > "$out/r4_wb_$offset.log" 2>&1 &
    "$model" -snr "$snr" -sectors "$sectors" -length 36864 -offset "$offset" -seed 61 -adapt 3 -wb 6 -watch 1 \
      > "$out/r4_wb_double_$offset.log" 2>&1 &
  done
  wait
  status=0
  for offset in 0.003 -0.003; do
    log=$out/r4_wb_$offset.log
    dlog=$out/r4_wb_double_$offset.log
    grep -q "zone 2T phase delay" "$dlog" || { echo "targets: FAIL, double model at offset $offset did not finish"; status=1; }
    slips=$(grep -m1 "cycle slips" "$log" | sed 's/det top: \([0-9]*\) cycle slips.*/\1/')
    nosync=$(grep -m1 "without sync" "$log" | sed 's/.* \([0-9]*\) without sync.*/\1/')
    ber=$(field "$log" "raw ber")
    echo "targets: offset $offset, $sectors sectors at $snr dB, $nosync without sync, raw ber $ber, $slips cycle slips"
    grep -m1 "2T phase delay .* programmed" "$log" | sed 's/^det top/targets: rtl/'
    grep -m1 "sectors (bound" "$log" | sed 's/^det top/targets: rtl/'
    grep -m1 "live-bank reads" "$log" | sed 's/^det top/targets: rtl/'
    grep "zone 2T phase delay\|, ber " "$dlog" | sed 's/^double model/targets: double model/'
    grep -q '^det top: PASS' "$log" || { grep '^det top: ' "$log" | grep -v 'after sector\|packet of' | tail -12; status=1; }
  done
  [ $status = 0 ] && echo "targets: r4-wb PASS" || echo "targets: r4-wb FAIL"
  exit $status
  ;;
*)
  echo "targets: FAIL, unknown part $part"
  exit 1
  ;;
esac

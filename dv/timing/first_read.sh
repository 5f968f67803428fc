#!/usr/bin/env bash
# first-read pull-in figures of the timing chapter from the double-precision model
# usage: first_read.sh sweep|sectors|tail; environment: MODEL (double_main), OUT, SECTORS
set -u
part=$1
model=${MODEL:?path of double_main}
out=${OUT:-.}
mkdir -p "$out"
[ -x "$model" ] || { echo "first-read: FAIL, $model is missing"; exit 1; }

case $part in
sweep)
  # every fit replaced by the true word plus a residual, 200 sectors of 4096 bits a point
  table=$out/fit_sweep.txt
  : > "$table"
  for offset in -0.003 0 0.003; do
    for residual in -0.4 -0.36 -0.3 -0.25 -0.2 -0.15 0 0.15 0.2 0.25 0.3 0.36 0.4; do
      line=$(WRC_DM_FIT_ERROR=$residual "$model" -snr 18.2 -sectors 200 -length 4096 -offset "$offset" \
        -seed 7 -adapt 3 2>/dev/null | grep "cycle slips") ||
        { echo "first-read: FAIL, model at offset $offset residual $residual did not finish"; exit 1; }
      decoded=$(echo "$line" | sed 's/.* \([0-9]*\) sectors decoded.*/\1/')
      slipped=$(echo "$line" | sed 's/.* cycle slips in \([0-9]*\) sectors.*/\1/')
      echo "$offset $residual $decoded $slipped" | tee -a "$table"
    done
  done
  echo "first-read: offset, residual in %, sectors decoded, sectors that slip"
  ;;
sectors)
  # 36,864-bit sectors at the BER 1e-3 point with the lms, every sector a first read, then learned
  sectors=${SECTORS:-200}
  status=0
  for offset in -0.003 0.003; do
    for mode in first learned; do
      wb=0
      [ $mode = learned ] && wb=2
      log=$out/first_read_${mode}_$offset.log
      WRC_DM_FIT_LOG=1 "$model" -snr 18.2 -sectors "$sectors" -length 36864 -offset "$offset" -seed 31 \
        -adapt 3 -wb $wb > "$log" 2> "$out/fits_${mode}_$offset.log" ||
        { echo "first-read: FAIL, model at offset $offset ($mode) did not finish"; exit 1; }
      echo "first-read: offset $offset, $mode: $(grep -m1 'cycle slips' "$log" | sed 's/.*decoded, //')"
      grep "slips first" "$log" | sed 's/^double model/first-read:  /'
      grep -q " 0 cycle slips" "$log" || status=1
    done
  done
  [ $status = 0 ] && echo "first-read: sectors PASS" || echo "first-read: sectors FAIL"
  exit $status
  ;;
tail)
  # residual of the unclamped fit over many short first reads, against a normal tail
  sectors=${SECTORS:-3766}
  for offset in -0.003 0.003; do
    fits=$out/fit_tail_$offset.txt
    WRC_DM_FIT_LOG=1 "$model" -snr 18.2 -sectors "$sectors" -length 512 -offset "$offset" -seed 17 \
      2>&1 >/dev/null | grep "^fit tag" > "$fits"
    awk -v o="$offset" '
      { e[NR] = $7 - $5; s += e[NR]; ss += e[NR] * e[NR] }
      END {
        if (NR < 100) { print "first-read: FAIL, only " NR " fits at offset " o; exit 1 }
        m = s / NR; sd = sqrt(ss / NR - m * m)
        for (i = 1; i <= NR; i++) { z = (e[i] - m) / sd; if (z > 3.5) hi++; if (z < -3.5) lo++; if (z * z > w * w) w = z }
        printf "first-read: offset %s, %d fits, unclamped residual mean %+.4f %%, rms %.4f %%, beyond -3.5 sigma %d, beyond +3.5 sigma %d (normal: %.1f each), largest %+.2f sigma\n", o, NR, m, sd, lo, hi, NR * 2.33e-4, w
      }' "$fits" || exit 1
  done
  ;;
*)
  echo "first-read: FAIL, unknown part $part"
  exit 1
  ;;
esac

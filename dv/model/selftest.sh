#!/bin/sh
# usage: selftest.sh [ROUNDTRIP_SEEDS] [FFMPEG_SEEDS]
#        selftest.sh cavlc [ROUNDTRIP_SEEDS] [FFMPEG_SEEDS]
set -eu

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
mode=all
if [ "${1:-}" = cavlc ]; then
    mode=cavlc
    shift
fi
roundtrips=${1:-3000}
ffseeds=${2:-150}
cli=build/model/ez_model_cli
work=build/model/selftest
failed=0

make -s -f dv/model/model.mk "$cli"

# CAVLC ONLY
if [ "$mode" = cavlc ]; then
    work=${BUILD:-build/model}/selftest_cavlc
    mkdir -p "$work"
    "$cli" roundtrip --seeds "$roundtrips" --first 200001 --set entropy=1 || failed=1
    "$cli" roundtrip --seeds "$((roundtrips / 3))" --first 300001 --set entropy=1 --set chroma_format_idc=0 ||
        failed=1
    "$cli" roundtrip --seeds "$((roundtrips / 3))" --first 400001 --set entropy=1 --set gen_heavy=1 \
        --set gen_level_limit_pct=30 --set gen_pcm_pct=20 || failed=1

    fixtures=0
    for stream in dv/tests/fixtures/cavlc_*.264; do
        [ -f "$stream" ] || continue
        fixtures=$((fixtures + 1))
        "$cli" decode "$stream" --quiet || failed=1
    done
    if [ "$fixtures" -eq 0 ]; then
        echo "selftest: no CAVLC fixtures found" >&2
        failed=1
    fi

    ffok=0
    ffbad=0
    seed=1
    while [ "$seed" -le "$ffseeds" ]; do
        extra=""
        [ $((seed % 3)) -eq 0 ] && extra="--set chroma_format_idc=0"
        # shellcheck disable=SC2086
        "$cli" gen --seed "$seed" --random --set entropy=1 $extra --save-params "$work/ff_$seed.params" \
            --nal "$work/ff_$seed.nal"
        if dv/scripts/ffmpeg_check.sh "$work/ff_$seed.params" "$work/ff_$seed.nal" "$work"; then
            ffok=$((ffok + 1))
        else
            echo "selftest: CAVLC seed $seed fails the ffmpeg check" >&2
            ffbad=$((ffbad + 1))
        fi
        seed=$((seed + 1))
    done
    seed=1
    while [ "$seed" -le "$((ffseeds / 3))" ]; do
        if "$cli" corner --seed "$seed" --mode $((1 + seed % 2)) --save-params "$work/corner_$seed.params" \
            --nal "$work/corner_$seed.nal" &&
            dv/scripts/ffmpeg_check.sh "$work/corner_$seed.params" "$work/corner_$seed.nal" "$work"; then
            ffok=$((ffok + 1))
        else
            echo "selftest: CAVLC corner seed $seed fails" >&2
            ffbad=$((ffbad + 1))
        fi
        seed=$((seed + 1))
    done
    echo "ffmpeg check of CAVLC slices: $ffok passed, $ffbad failed"
    [ "$ffbad" -eq 0 ] || failed=1

    if [ "$failed" -ne 0 ]; then
        echo "selftest cavlc: FAILED"
        exit 1
    fi
    echo "selftest cavlc: passed"
    exit 0
fi

mkdir -p "$work"
"$cli" roundtrip --seeds "$roundtrips" || failed=1
"$cli" roundtrip --seeds "$roundtrips" --first 200001 --set entropy=1 || failed=1
"$cli" roundtrip --seeds "$((roundtrips / 3))" --first 100001 --set gen_heavy=1 --set gen_level_limit_pct=20 \
    --set gen_steer=1 --set gen_pcm_ep_pct=30 || failed=1
"$cli" errcheck || failed=1
"$cli" fuzz --seeds "$roundtrips" || failed=1

fixtures=0
for stream in dv/tests/fixtures/*.264; do
    fixtures=$((fixtures + 1))
    "$cli" decode "$stream" --quiet || failed=1
done
if [ "$fixtures" -eq 0 ]; then
    echo "selftest: no fixtures found" >&2
    failed=1
fi

ffok=0
ffbad=0
seed=1
while [ "$seed" -le "$ffseeds" ]; do
    "$cli" gen --seed "$seed" --random --set entropy=$((seed % 2)) --save-params "$work/ff_$seed.params" \
        --nal "$work/ff_$seed.nal"
    if dv/scripts/ffmpeg_check.sh "$work/ff_$seed.params" "$work/ff_$seed.nal" "$work"; then
        ffok=$((ffok + 1))
    else
        echo "selftest: seed $seed fails the ffmpeg check" >&2
        ffbad=$((ffbad + 1))
    fi
    seed=$((seed + 1))
done
echo "ffmpeg check: $ffok passed, $ffbad failed"
[ "$ffbad" -eq 0 ] || failed=1

if [ "$failed" -ne 0 ]; then
    echo "selftest: FAILED"
    exit 1
fi
echo "selftest: passed"

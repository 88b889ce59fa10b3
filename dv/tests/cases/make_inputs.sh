#!/usr/bin/env bash
# =============================================================================
# make_inputs.sh : raw luma test sequences made with ffmpeg
# =============================================================================
set -euo pipefail

out_dir=${1:?usage: make_inputs.sh OUT_DIR}
command -v ffmpeg >/dev/null || { echo "make_inputs.sh: ffmpeg not found" >&2; exit 1; }
mkdir -p "$out_dir"

# Sources by generator name
source_of() {
    local name=$1 size=$2
    case $name in
        testsrc2)   echo "testsrc2=size=$size:rate=30" ;;
        mandelbrot) echo "mandelbrot=size=$size:rate=30,zoompan=z='1.0+0.02*on':x='iw/2-iw/zoom/2+3*on':y='ih/2-ih/zoom/2+2*on':d=1:s=$size" ;;
        noise)      echo "color=c=0x808080:size=$size:rate=30,noise=alls=60:allf=t+u" ;;
        pan)        echo "testsrc2=size=480x400:rate=30,crop=${size%x*}:${size#*x}:x='4*n':y='3*n'" ;;
        pan_mandelbrot) echo "mandelbrot=size=480x400:rate=30,crop=${size%x*}:${size#*x}:x='4*n':y='3*n'" ;;
        zoom)       source_of mandelbrot "$size" ;;
    esac
}

# One clip per format, skipped when present
make_clip() {
    local name=$1 size=$2 frames=$3 format=$4 suffix=$5
    local file="$out_dir/${name}_${size}_${suffix}.raw"
    [ -s "$file" ] && return 0
    ffmpeg -nostdin -loglevel error -y -f lavfi -i "$(source_of "$name" "$size")" \
        -frames:v "$frames" -pix_fmt "$format" -f rawvideo "$file.part"
    mv "$file.part" "$file"
}

for size in 352x288 1280x720; do
    for name in testsrc2 mandelbrot noise; do
        make_clip "$name" "$size" 3 gray    8
        make_clip "$name" "$size" 3 gray10le 10
    done
done
make_clip testsrc2 1928x128 3 gray     8
make_clip testsrc2 1928x128 3 gray10le 10

# Throughput pictures
for name in testsrc2 mandelbrot noise; do
    make_clip "$name" 3840x256 3 gray     8
    make_clip "$name" 3840x256 3 gray10le 10
done

# Lookahead throughput pictures, 3840x512 with a lowres picture of 1920x256
make_clip testsrc2 3840x512 3 gray     8
make_clip testsrc2 3840x512 3 gray10le 10

# Quality sequences: a crop window moving 4 and 3 samples a frame over two
# sources, and a zoom. The crop of the 4:2:0 testsrc2 source rounds its row
# offset down to even, so that pan moves (4, 2) and (4, 4) in turn.
make_clip pan  352x288 6 gray 8
make_clip pan_mandelbrot 352x288 6 gray 8
make_clip zoom 352x288 6 gray 8

echo "make_inputs.sh: $(ls "$out_dir" | wc -l) files in $out_dir"

#!/usr/bin/env bash
set -euo pipefail
export LC_ALL=C

unit=${1:?usage: draw.sh UNIT COUNT}
count=${2:?usage: draw.sh UNIT COUNT}
if ! [[ $count =~ ^[1-9][0-9]*$ ]]; then
  echo "COUNT must be a positive number" >&2
  exit 1
fi
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
seed=dv/mutants/shuf.seed

shopt -s nullglob
files=(rtl/"$unit"/*.v)
if [ ${#files[@]} = 0 ]; then
  echo "no RTL files in rtl/$unit" >&2
  exit 1
fi

if [ ! -f "$table" ]; then
  {
    echo "# Deliberate one-line faults for measuring the unit tests. None of them is a design change."
    printf 'id\tunit\tclass\tfile\tline\told\tnew\ttest\n'
  } > "$table"
fi

# OPERATORS
# Each operator changes the first place in the code part of a line where it applies.
# A loop step is never reversed, because the loop would not end.
read -r -d '' operators <<'PERL' || true
our @operators = (
  sub { $_[0] =~ s/\bif \(((?:[^()]++|\((?1)\))*)\)/if (!($1))/ },
  sub { $_[0] =~ s/(==|!=)/$1 eq "==" ? "!=" : "=="/e },
  sub { $_[0] =~ s/(&&|\|\|| & | \| )/{"&&" => "||", "||" => "&&", " & " => " | ", " | " => " & "}->{$1}/e },
  sub { $_[0] !~ /^for\b/ && $_[0] =~ s/ ([+-]) (?=\d)/$1 eq "+" ? " - " : " + "/e },
  sub { $_[0] =~ s/(?<![\w'])1'b([01])\b/"1'b" . (1 - $1)/e },
  sub { $_[0] =~ s/ (?:&&|\|\||&|\|) [!~]?(?:\w+(?:\[[^\]]*\])*|(\((?:[^()]++|(?1))*\)))// },
  sub { $_[0] =~ s/ (>=|<|>) /{"<" => " <= ", ">" => " >= ", ">=" => " > "}->{$1}/e },
  sub { $_[0] =~ s/[!~](?=[\w(])// },
);

sub mutate {
  my ($text, $first) = @_;
  my ($code, $comment) = $text =~ m{^(.*?)(\s*//.*)?$};
  for my $step (0 .. $#operators) {
    my $changed = $code;
    if ($operators[($first + $step) % @operators]->($changed) && $changed ne $code) {
      return $changed . ($comment // "");
    }
  }
  return undef;
}
PERL

# CANDIDATE LINES
# Control lines hold a condition, a comparison or an update of a state, enable or
# pointer. Declarations, comments, reset branches and lines already in the table
# are left out.
candidates=$(perl -e "$operators"'
  my (%taken, $in_reset);
  open(my $rows, "<", shift @ARGV) or die;
  while (<$rows>) { my @f = split /\t/; $taken{"$f[3]:$f[4]"} = 1 if @f > 4; }
  while (my $line = <>) {
    chomp $line;
    next if $line =~ /\t/;
    (my $text = $line) =~ s/^\s+|\s+$//g;
    my ($code) = $text =~ m{^(.*?)(?:\s*//.*)?$};
    next if $code eq "" || $code =~ m{^(/\*|\*|`)};
    next if $code =~ /^(input|output|inout|wire|reg|integer|genvar|localparam|parameter|module|endmodule|function|endfunction)\b/;
    $in_reset = 1 if $code =~ /\bif\s*\(\s*!\s*rst_n\s*\)/;
    $in_reset = 0 if $code =~ /\belse\b/;
    next if $in_reset || $taken{"$ARGV:$."};
    next unless defined mutate($text, 0);
    my ($target) = $code =~ /^(?:assign\s+)?([^=<]*?)\s*<?=[^=]/;
    my $control = $code =~ /\b(if|case[zx]?)\s*\(|==|!=|&&|\|\||\?| < | > | >= /
      || (defined $target && $target =~ /state|valid|_en\b|enable|ready|head|tail|ptr|count|busy|full|empty|stall|kill|flush|grant|hit|sel/);
    print join("\t", $ARGV, $., $control ? "control" : "data", $text), "\n";
  } continue { if (eof) { close ARGV; $in_reset = 0; } }
' "$table" "${files[@]}")

# DRAW
# Odd counts give the extra line to whichever class the table holds fewer of.
control_rows=$(awk -F'\t' '$3 == "control"' "$table" | wc -l)
data_rows=$(awk -F'\t' '$3 == "data"' "$table" | wc -l)
control_count=$((count / 2))
if [ $((count % 2)) = 1 ] && [ "$control_rows" -le "$data_rows" ]; then
  control_count=$((control_count + 1))
fi

pick() {
  grep -P "^[^\t]*\t[^\t]*\t$1\t" <<<"$candidates" | shuf -n "$2" --random-source="$seed" || true
}
drawn=$(pick control "$control_count")
drawn_control=$(grep -c . <<<"$drawn" || true)
drawn=$(printf '%s\n%s' "$drawn" "$(pick data $((count - drawn_control)))" | grep . || true)

# A unit short of one class takes the rest from the other, so the table stays near half.
missing=$((count - $(grep -c . <<<"$drawn" || true)))
if [ "$missing" -gt 0 ]; then
  extra=$(grep -vxF -f <(printf '%s\n' "$drawn") <<<"$candidates" | shuf -n "$missing" --random-source="$seed" || true)
  drawn=$(printf '%s\n%s' "$drawn" "$extra" | grep . || true)
  echo "rtl/$unit is short of one class, so $missing lines come from the other" >&2
fi
if [ "$(grep -c . <<<"$drawn" || true)" -lt "$count" ]; then
  echo "rtl/$unit has too few candidate lines for $count mutants" >&2
  exit 1
fi

# NEW ROWS
next_id=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ {n = substr($1, 2) + 0; if (n > max) max = n} END {print max + 1}' "$table")
perl -e "$operators"'
  my ($unit, $id) = (shift, shift);
  while (<>) {
    chomp;
    my ($file, $number, $class, $text) = split /\t/;
    my $new = mutate($text, $id);
    printf "m%02d\t%s\t%s\t%s\t%s\t%s\t%s\t-\n", $id, $unit, $class, $file, $number, $text, $new;
    $id++;
  }
' "$unit" "$next_id" <<<"$drawn" | tee -a "$table"

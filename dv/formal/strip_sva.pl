#!/usr/bin/env perl
# Blanks concurrent assertions, which the formal front end does not read.
# Lines are kept, so messages still point at the original line numbers.
# A label may stand on the line before its assertion, as the formatter leaves it.
use strict;
use warnings;

my $depth = -1;
my $label;
while (my $line = <STDIN>) {
  if ($depth < 0 && $line =~ /^\s*(\w+\s*:\s*)?(assert|assume|cover)\s+property\b/) {
    $depth = 0;
  }
  if ($depth >= 0) {
    if (defined $label) {
      print "\n";
      undef $label;
    }
    my $open = () = $line =~ /\(/g;
    my $close = () = $line =~ /\)/g;
    $depth += $open - $close;
    print "\n";
    $depth = -1 if $depth <= 0 && $line =~ /;\s*$/;
    next;
  }
  print $label if defined $label;
  undef $label;
  if ($line =~ /^\s*\w+\s*:\s*$/) {
    $label = $line;
    next;
  }
  print $line;
}
print $label if defined $label;

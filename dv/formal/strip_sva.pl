#!/usr/bin/env perl
# Blanks concurrent assertions, which the formal front end does not read.
# Lines are kept, so messages still point at the original line numbers.
use strict;
use warnings;

my $depth = -1;
while (my $line = <STDIN>) {
  if ($depth < 0 && $line =~ /^\s*\w+\s*:\s*(assert|assume|cover)\s+property\b/) {
    $depth = 0;
  }
  if ($depth >= 0) {
    my $open = () = $line =~ /\(/g;
    my $close = () = $line =~ /\)/g;
    $depth += $open - $close;
    print "\n";
    $depth = -1 if $depth <= 0 && $line =~ /;\s*$/;
    next;
  }
  print $line;
}

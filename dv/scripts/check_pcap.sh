#!/usr/bin/env bash
# Checks the Ethernet, 802.1Q, IP and UDP framing of captured frames with tshark.
# Usage: check_pcap.sh FILE.pcap [FILE.pcap...]
#
# The transport's UDP port is decoded as plain data. The UDP checksum is 0 by
# specification, which tshark reports as illegal on IPv6; that one report is ignored.
# Every other error or warning from those protocols, any malformed frame and any frame
# that is not Ethernet, 802.1Q, IPv4 or IPv6, UDP and data fails the check.
set -uo pipefail

UDP_DPORT=${UDP_DPORT:-19540}

command -v tshark > /dev/null || { echo "check_pcap: tshark not found"; exit 2; }
[[ $# -gt 0 ]] || { echo "usage: check_pcap.sh FILE.pcap..."; exit 2; }

failed=0
for file in "$@"; do
  if [[ ! -s "$file" ]]; then
    echo "check_pcap: $file is missing or empty"
    failed=1
    continue
  fi
  options=(-n -r "$file" -d "udp.port==$UDP_DPORT,data" -o ip.check_checksum:TRUE)

  # Every frame must dissect as the expected stack
  if ! stacks=$(tshark "${options[@]}" -T fields -e frame.number -e frame.protocols 2> /dev/null); then
    echo "check_pcap: tshark could not read $file"
    failed=1
    continue
  fi
  frames=$(grep -c . <<< "$stacks")
  bad_stacks=$(grep -Ev $'\teth:ethertype:vlan:ethertype:(ip|ipv6):udp:data$' <<< "$stacks" || true)
  if [[ "$frames" -eq 0 ]]; then
    echo "check_pcap: $file holds no frames"
    failed=1
  fi
  if [[ -n "$bad_stacks" ]]; then
    echo "check_pcap: $file: frames with an unexpected protocol stack:"
    head -5 <<< "$bad_stacks"
    failed=1
  fi

  # Expert errors and warnings of the framing protocols, and malformed frames
  if ! expert=$(tshark "${options[@]}" -q -z expert 2> /dev/null); then
    echo "check_pcap: tshark expert summary failed on $file"
    failed=1
    continue
  fi
  faults=$(awk '
    /^(Errors|Warnings) \(/ { severe = 1; next }
    /^(Notes|Chats|Comments) \(/ { severe = 0; next }
    severe && $1 ~ /^[0-9]+$/ {
      protocol = $3
      summary = ""
      for (i = 4; i <= NF; i++) summary = summary (i > 4 ? " " : "") $i
      if (protocol == "UDP" && summary == "Illegal checksum value (0)") next
      if ($2 == "Malformed" || protocol ~ /^(ETH|Ethernet|eth|VLAN|802\.1Q|IPv4|IP|IPv6|UDP)$/) print
    }' <<< "$expert")
  if [[ -n "$faults" ]]; then
    echo "check_pcap: $file: framing faults:"
    echo "$faults"
    failed=1
  fi
  [[ $failed -eq 0 ]] && echo "check_pcap: $file: $frames frames, framing clean"
done
exit $failed

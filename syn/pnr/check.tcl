# Check a routed run at both corners

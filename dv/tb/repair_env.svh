// Fuse and repair helpers shared by the analysis and fuse-manager tests.

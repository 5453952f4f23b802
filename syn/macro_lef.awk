# copy of a macro abstract with its M4 obstruction drawn over the whole macro
/^  SIZE / {
  width = $2
  height = $4
}
/^  OBS/ {
  obstruction = 1
}
obstruction && $1 == "LAYER" {
  layer = $2
}
obstruction && layer == "M4" && $1 == "RECT" {
  sub(/RECT .*/, "RECT 0 0 " width " " height " ;")
}
/^  END$/ {
  obstruction = 0
}
{
  print
}
